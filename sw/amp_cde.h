/*
 * Amphora-CDE minimal driver: queue ring set-up, descriptor posting, doorbell and completion
 * polling over a memory-mapped register window.
 *
 * Layouts follow doc/descriptors.rst; registers follow doc/registers.rst through the generated
 * amp_cde_regs.h. The host is little-endian, like the records.
 *
 * Ordering: descriptors and completion records live in host memory that the block reads and
 * writes through its AXI4 manager port. The driver orders its memory stores before the doorbell
 * write with AMP_CDE_WMB() and its completion-record loads after the valid flag with
 * AMP_CDE_RMB(). The defaults are C11 fences, which order memory for other threads only; a
 * platform whose device accesses need more (an I/O barrier, or cache maintenance for memory
 * that is not coherent with the block) defines both macros before including this header.
 */
#ifndef AMP_CDE_H
#define AMP_CDE_H

#include <stddef.h>
#include <stdint.h>

#include "amp_cde_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#if defined(__BYTE_ORDER__) && (__BYTE_ORDER__ != __ORDER_LITTLE_ENDIAN__)
#error "amp_cde: the descriptor and completion layouts need a little-endian host"
#endif

#ifndef AMP_CDE_WMB
#include <stdatomic.h>
#define AMP_CDE_WMB() atomic_thread_fence(memory_order_seq_cst)
#endif
#ifndef AMP_CDE_RMB
#include <stdatomic.h>
#define AMP_CDE_RMB() atomic_thread_fence(memory_order_seq_cst)
#endif

/* Descriptor opcodes, formats, levels and Huffman modes (doc/descriptors.rst). */
enum amp_cde_opcode { AMP_CDE_OP_NOP = 0, AMP_CDE_OP_COMPRESS = 1, AMP_CDE_OP_DECOMPRESS = 2 };
enum amp_cde_format { AMP_CDE_FMT_RAW = 0, AMP_CDE_FMT_ZLIB = 1, AMP_CDE_FMT_GZIP = 2 };
enum amp_cde_level { AMP_CDE_LEVEL_FAST = 0, AMP_CDE_LEVEL_DEFAULT = 1 };
enum amp_cde_huff {
    AMP_CDE_HUFF_STORED = 0,
    AMP_CDE_HUFF_FIXED = 1,
    AMP_CDE_HUFF_DYNAMIC = 2,
    AMP_CDE_HUFF_AUTO = 3
};

#define AMP_CDE_FLAG_FIRST 0x01u
#define AMP_CDE_FLAG_LAST 0x02u
#define AMP_CDE_FLAG_GATHER 0x04u
#define AMP_CDE_FLAG_IRQ 0x08u

/* Completion record: flags bit 7 is set in every record the block writes. */
#define AMP_CDE_CMPL_FLAG_VALID 0x80u
#define AMP_CDE_CMPL_OK 0u

/* Descriptor, 64 bytes. */
struct amp_cde_desc {
    uint8_t opcode;
    uint8_t format;
    uint8_t level;
    uint8_t huff;
    uint8_t lanes;
    uint8_t flags;
    uint16_t prime_len;
    uint64_t src_addr;
    uint32_t src_len;
    uint32_t dst_cap;
    uint64_t dst_addr;
    uint64_t cmpl_addr;
    uint64_t ctx_addr;
    uint32_t job_id;
    uint16_t gather_count;
    uint8_t reserved[10];
};

/* Completion record, 32 bytes, 32-byte aligned in host memory. */
struct amp_cde_cmpl {
    uint8_t status;
    uint8_t err_code;
    uint8_t queue;
    uint8_t flags;
    uint32_t job_id;
    uint32_t consumed;
    uint32_t produced;
    uint32_t checksum;
    uint32_t err_bit_offset;
    uint32_t start_stamp;
    uint32_t end_stamp;
};

_Static_assert(sizeof(struct amp_cde_desc) == 64, "descriptor is 64 bytes");
_Static_assert(offsetof(struct amp_cde_desc, src_addr) == 8, "src_addr at byte 8");
_Static_assert(offsetof(struct amp_cde_desc, cmpl_addr) == 32, "cmpl_addr at byte 32");
_Static_assert(offsetof(struct amp_cde_desc, job_id) == 48, "job_id at byte 48");
_Static_assert(sizeof(struct amp_cde_cmpl) == 32, "completion record is 32 bytes");
_Static_assert(offsetof(struct amp_cde_cmpl, end_stamp) == 28, "end_stamp at byte 28");

/* One device: the base of its 64 KiB register window. */
struct amp_cde_dev {
    volatile uint8_t *base;
    uint32_t num_queues;
};

/* One queue's ring: 2**log2_entries descriptors at desc (CPU view) and bus_addr (device view). */
struct amp_cde_ring {
    struct amp_cde_desc *desc;
    uint64_t bus_addr;
    uint32_t queue;
    uint32_t log2_entries;
    uint32_t tail;
};

enum amp_cde_status {
    AMP_CDE_OK = 0,
    AMP_CDE_ERR_ID = -1,      /* ID register does not read "AMPC" */
    AMP_CDE_ERR_ARG = -2,     /* queue, ring size or alignment out of range */
    AMP_CDE_ERR_FULL = -3,    /* ring holds 2**log2_entries - 1 posted descriptors */
    AMP_CDE_ERR_TIMEOUT = -4, /* no completion record within the poll budget */
    AMP_CDE_ERR_QUEUE = -5    /* queue reports a fault or an ignored doorbell */
};

/* Check the ID, read the queue count and set CTRL.ENABLE. */
int amp_cde_init(struct amp_cde_dev *dev, volatile void *base);

/* Disable the queue, program its ring and MSI off, then enable it with a priority class
 * (1 is served before 0) and a weighted round-robin weight (0 to 15, 0 counts as 1). */
int amp_cde_queue_init(struct amp_cde_dev *dev, struct amp_cde_ring *ring, uint32_t queue,
                       struct amp_cde_desc *desc, uint64_t bus_addr, uint32_t log2_entries,
                       uint32_t prio_class, uint32_t weight);

/* Copy a descriptor into the ring at the software tail; the doorbell is separate, so that
 * several descriptors can be posted with one doorbell. */
int amp_cde_post(struct amp_cde_dev *dev, struct amp_cde_ring *ring,
                 const struct amp_cde_desc *d);

/* Make the posted descriptors visible, then write the tail to QTAIL. */
void amp_cde_doorbell(struct amp_cde_dev *dev, const struct amp_cde_ring *ring);

/* Wait until the record's valid flag is set (software clears the record before posting), at
 * most max_polls reads; AMP_CDE_OK when it arrived, whatever its status. */
int amp_cde_poll(const volatile struct amp_cde_cmpl *c, uint32_t max_polls);

/* QSTATUS of the ring's queue: AMP_CDE_ERR_QUEUE when FAULT or DB_OVF is set. */
int amp_cde_queue_check(struct amp_cde_dev *dev, const struct amp_cde_ring *ring);

#ifdef __cplusplus
}
#endif

#endif /* AMP_CDE_H */
