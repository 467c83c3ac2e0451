/*
 * Amphora-CDE driver: queue ring set-up, descriptors of every job type (compress, decompress,
 * nop), gather lists, stateful decompress contexts, doorbell and completion polling, and the
 * performance, trace and debug registers.
 *
 * Layouts follow doc/descriptors.rst; registers follow doc/registers.rst through the generated
 * amp_cde_regs.h. The host is little-endian, like the records.
 *
 * Platform access: the driver touches the block only through a struct amp_cde_bus, which the
 * platform supplies: 32-bit register reads and writes at a byte offset of the register window
 * (a read or write answered with an AXI4-Lite error returns nonzero), reads and writes of
 * device-visible memory at bus addresses, and a wait between completion polls.
 * amp_cde_mmio_bus() gives the hooks of a platform whose window is mapped at a CPU pointer and
 * whose memory is coherent with the block at bus address = CPU address + a fixed offset.
 *
 * Ordering: the driver writes descriptors, gather lists and cleared completion records through
 * mem_write before the doorbell's reg_write, and reads a completion record's other fields only
 * after its flags byte showed the valid bit. The memory-mapped hooks order these with
 * AMP_CDE_WMB() and AMP_CDE_RMB() (C11 fences by default); a platform whose device accesses
 * need more (an I/O barrier, cache maintenance) defines both before including this header, or
 * supplies hooks of its own.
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

/* Descriptor flags (byte 5). */
#define AMP_CDE_FLAG_FIRST 0x01u
#define AMP_CDE_FLAG_LAST 0x02u
#define AMP_CDE_FLAG_GATHER 0x04u
#define AMP_CDE_FLAG_IRQ 0x08u
#define AMP_CDE_FLAG_MIDDLE 0x10u

/* The place of a decompress job in a stateful stream (doc/descriptors.rst, "Stateful
 * streams"): its flags are first, middle or last alone; a whole stream is one job. */
enum amp_cde_stream_pos {
    AMP_CDE_POS_WHOLE = 0,
    AMP_CDE_POS_FIRST = 1,
    AMP_CDE_POS_MIDDLE = 2,
    AMP_CDE_POS_LAST = 3
};

/* Completion record: flags bit 7 is set in every record the block writes. */
#define AMP_CDE_CMPL_FLAG_VALID 0x80u
#define AMP_CDE_CMPL_OK 0u

/* Alignments of the buffers the block reads or writes. */
#define AMP_CDE_RING_ALIGN 64u
#define AMP_CDE_CMPL_ALIGN 32u
#define AMP_CDE_CTX_ALIGN 64u
#define AMP_CDE_CTX_BYTES 34880u
#define AMP_CDE_ADDR_MASK 0x0000ffffffffffffull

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

/* Gather-list entry, 16 bytes: the entries' bytes in list order form the source. */
struct amp_cde_gather_entry {
    uint64_t addr;
    uint32_t len;
    uint32_t reserved;
};

_Static_assert(sizeof(struct amp_cde_desc) == 64, "descriptor is 64 bytes");
_Static_assert(offsetof(struct amp_cde_desc, src_addr) == 8, "src_addr at byte 8");
_Static_assert(offsetof(struct amp_cde_desc, cmpl_addr) == 32, "cmpl_addr at byte 32");
_Static_assert(offsetof(struct amp_cde_desc, job_id) == 48, "job_id at byte 48");
_Static_assert(offsetof(struct amp_cde_desc, gather_count) == 52, "gather_count at byte 52");
_Static_assert(sizeof(struct amp_cde_cmpl) == 32, "completion record is 32 bytes");
_Static_assert(offsetof(struct amp_cde_cmpl, end_stamp) == 28, "end_stamp at byte 28");
_Static_assert(sizeof(struct amp_cde_gather_entry) == 16, "gather entry is 16 bytes");

/* The platform's access to the block (see the top of this file). */
struct amp_cde_bus {
    void *ctx;
    int (*reg_read)(void *ctx, uint32_t offset, uint32_t *value);
    int (*reg_write)(void *ctx, uint32_t offset, uint32_t value);
    void (*mem_read)(void *ctx, uint64_t bus_addr, void *dst, size_t len);
    void (*mem_write)(void *ctx, uint64_t bus_addr, const void *src, size_t len);
    void (*wait)(void *ctx, uint32_t core_cycles);
};

/* State of the memory-mapped hooks: window base and bus address minus CPU address. */
struct amp_cde_mmio {
    volatile uint8_t *base;
    uintptr_t bus_offset;
};

/* One device. */
struct amp_cde_dev {
    const struct amp_cde_bus *bus;
    uint32_t num_queues;
    uint32_t num_counters;
    uint32_t num_cmp_lanes;
    uint32_t num_inf_lanes;
};

/* One queue's ring: 2**log2_entries descriptors at bus_addr. */
struct amp_cde_ring {
    uint64_t bus_addr;
    uint32_t queue;
    uint32_t log2_entries;
    uint32_t tail;
};

enum amp_cde_status {
    AMP_CDE_OK = 0,
    AMP_CDE_ERR_ID = -1,      /* ID register does not read "AMPC" */
    AMP_CDE_ERR_ARG = -2,     /* queue, ring size, alignment or field out of range */
    AMP_CDE_ERR_FULL = -3,    /* ring holds 2**log2_entries - 1 posted descriptors */
    AMP_CDE_ERR_TIMEOUT = -4, /* no completion record or halt within the poll budget */
    AMP_CDE_ERR_QUEUE = -5,   /* queue reports a fault or an ignored doorbell */
    AMP_CDE_ERR_BUS = -6      /* a register access was answered with an error */
};

/* Hooks for a memory-mapped window and coherent memory; wait spins on CYCLE_LO. */
void amp_cde_mmio_bus(struct amp_cde_bus *bus, struct amp_cde_mmio *mmio, volatile void *base,
                      uintptr_t bus_offset);

/* Check the ID, read the configuration from CAPS0/CAPS1 and set CTRL.ENABLE. */
int amp_cde_init(struct amp_cde_dev *dev, const struct amp_cde_bus *bus);

/* Raw register access at a byte offset of the window. */
int amp_cde_reg_read(const struct amp_cde_dev *dev, uint32_t offset, uint32_t *value);
int amp_cde_reg_write(const struct amp_cde_dev *dev, uint32_t offset, uint32_t value);

/* Disable the queue, program its ring and MSI off, then enable it with a priority class
 * (1 is served before 0) and a weighted round-robin weight (0 to 15, 0 counts as 1). */
int amp_cde_queue_init(struct amp_cde_dev *dev, struct amp_cde_ring *ring, uint32_t queue,
                       uint64_t bus_addr, uint32_t log2_entries, uint32_t prio_class,
                       uint32_t weight);

/* The queue's message-signaled completion write: data to addr (4-byte aligned). */
int amp_cde_queue_msi(struct amp_cde_dev *dev, uint32_t queue, uint64_t addr, uint32_t data,
                      int enable);

/* Descriptor builders: every field not named is zero. */
void amp_cde_desc_nop(struct amp_cde_desc *d, uint64_t cmpl_addr, uint32_t job_id);
void amp_cde_desc_compress(struct amp_cde_desc *d, enum amp_cde_format fmt,
                           enum amp_cde_level level, enum amp_cde_huff huff, uint32_t lanes,
                           uint32_t prime_len, uint64_t src_addr, uint32_t src_len,
                           uint64_t dst_addr, uint32_t dst_cap, uint64_t cmpl_addr,
                           uint32_t job_id);
void amp_cde_desc_decompress(struct amp_cde_desc *d, enum amp_cde_format fmt,
                             uint64_t src_addr, uint32_t src_len, uint64_t dst_addr,
                             uint32_t dst_cap, uint64_t cmpl_addr, uint32_t job_id);

/* Write a gather list of count entries at list_addr and make d's source that list: sets the
 * gather flag, src_addr, gather_count and src_len (the sum of the lengths). */
int amp_cde_desc_gather(struct amp_cde_dev *dev, struct amp_cde_desc *d, uint64_t list_addr,
                        const struct amp_cde_gather_entry *entries, uint32_t count);

/* Mark a decompress descriptor as a job of a stateful stream with its context record. */
int amp_cde_desc_stream(struct amp_cde_desc *d, enum amp_cde_stream_pos pos,
                        uint64_t ctx_addr);

/* Request the queue's MSI after the record. */
void amp_cde_desc_irq(struct amp_cde_desc *d);

/* Clear the descriptor's completion record and copy the descriptor into the ring at the
 * software tail; the doorbell is separate, so several descriptors share one doorbell. */
int amp_cde_post(struct amp_cde_dev *dev, struct amp_cde_ring *ring,
                 const struct amp_cde_desc *d);

/* Write the tail to QTAIL (the posted descriptors are in memory before it). */
int amp_cde_doorbell(struct amp_cde_dev *dev, const struct amp_cde_ring *ring);

/* Poll the record at cmpl_addr until its valid flag is set, at most max_polls reads with
 * poll_cycles core cycles between them, and copy it to out; AMP_CDE_OK when it arrived,
 * whatever its status. */
int amp_cde_wait(struct amp_cde_dev *dev, uint64_t cmpl_addr, struct amp_cde_cmpl *out,
                 uint32_t max_polls, uint32_t poll_cycles);

/* QSTATUS of the ring's queue: AMP_CDE_ERR_QUEUE when FAULT or DB_OVF is set. */
int amp_cde_queue_check(struct amp_cde_dev *dev, const struct amp_cde_ring *ring);

/* Performance counters: event select (a write also clears the counter), control, and a
 * 64-bit read of the counter's snapshot (take one with AMP_PERF_REGS__PERF_CTRL__SNAPSHOT_bm
 * first). */
int amp_cde_perf_select(struct amp_cde_dev *dev, uint32_t counter, uint32_t event,
                        uint32_t lane, uint32_t sub);
int amp_cde_perf_ctrl(struct amp_cde_dev *dev, uint32_t ctrl);
int amp_cde_perf_read(struct amp_cde_dev *dev, uint32_t counter, uint64_t *value);

/* Trace: the per-job trace ring in memory, the on-chip trace's trigger and control, and a
 * 64-bit read of on-chip entry index (low half first, which latches the high half). */
int amp_cde_trace_ring(struct amp_cde_dev *dev, uint64_t base, uint32_t log2_entries);
int amp_cde_trace_trigger(struct amp_cde_dev *dev, uint32_t kind, uint32_t value);
int amp_cde_trace_ctrl(struct amp_cde_dev *dev, uint32_t ctrl);
int amp_cde_trace_read(struct amp_cde_dev *dev, uint32_t index, uint64_t *value);

/* Debug: halt mode (AMP_HALT_MODE_E__*), one step, wait until DBG_STATUS.HALTED (where gets
 * DBG_STATUS.WHERE), and reads of count words of a debug-window target from word addr while
 * halted. */
int amp_cde_dbg_halt(struct amp_cde_dev *dev, uint32_t mode);
int amp_cde_dbg_step(struct amp_cde_dev *dev);
int amp_cde_dbg_wait_halted(struct amp_cde_dev *dev, uint32_t *where, uint32_t max_polls,
                            uint32_t poll_cycles);
int amp_cde_dbg_win_read(struct amp_cde_dev *dev, uint32_t target, uint32_t lane,
                         uint32_t addr, uint32_t *words, uint32_t count);

#ifdef __cplusplus
}
#endif

#endif /* AMP_CDE_H */
