/*
 * Amphora-CDE driver (see amp_cde.h).
 *
 * Register offsets come from the generated structures with offsetof; the generated structures
 * are packed, and a compiler may split an access through a packed member on a target without
 * unaligned loads, so the driver never dereferences them: every access is one 32-bit
 * reg_read or reg_write of the platform's hooks.
 */
#include "amp_cde.h"

#include <string.h>

#define AMP_CDE_BLOCK_ID 0x414d5043u
#define AMP_CDE_RING_LOG2_MIN 1u
#define AMP_CDE_RING_LOG2_MAX 15u
#define AMP_CDE_WEIGHT_MAX 15u
#define AMP_CDE_MSI_ALIGN 4u
#define AMP_CDE_GATHER_MAX 0xffffu

#define AMP_CDE_REGION_OFF(region, type, reg) \
    (offsetof(amp_cde_regs_t, region) + offsetof(type, reg))
#define AMP_CDE_GLOBAL_OFF(reg) AMP_CDE_REGION_OFF(GLOBAL, amp_global_regs_t, reg)
#define AMP_CDE_PERF_OFF(reg) AMP_CDE_REGION_OFF(PERF, amp_perf_regs_t, reg)
#define AMP_CDE_TRACE_OFF(reg) AMP_CDE_REGION_OFF(TRACE, amp_trace_regs_t, reg)
#define AMP_CDE_DBG_OFF(reg) AMP_CDE_REGION_OFF(DBG, amp_dbg_regs_t, reg)
#define AMP_CDE_QUEUE_OFF(q, reg)                                                                \
    (offsetof(amp_cde_regs_t, QM) + offsetof(amp_qm_regs_t, QUEUE) +                            \
     (size_t)(q) * sizeof(amp_queue_regs__stride40_t) + offsetof(amp_queue_regs__stride40_t, reg))
#define AMP_CDE_PERF_SEL_OFF(n) (AMP_CDE_PERF_OFF(PERF_SEL) + 4u * (size_t)(n))
#define AMP_CDE_PERF_CNT_OFF(n, half)                                                          \
    (AMP_CDE_PERF_OFF(PERF_CNT) + (size_t)(n) * sizeof(amp_perf_cnt_regs_t) +                  \
     offsetof(amp_perf_cnt_regs_t, half))

/* Memory-mapped hooks ------------------------------------------------------------------- */

static int mmio_reg_read(void *ctx, uint32_t offset, uint32_t *value)
{
    const struct amp_cde_mmio *m = ctx;

    *value = *(volatile const uint32_t *)(const volatile void *)(m->base + offset);
    return 0;
}

static int mmio_reg_write(void *ctx, uint32_t offset, uint32_t value)
{
    const struct amp_cde_mmio *m = ctx;

    /* Memory stores before a register write (the doorbell) must reach the block first. */
    AMP_CDE_WMB();
    *(volatile uint32_t *)(volatile void *)(m->base + offset) = value;
    return 0;
}

static void mmio_mem_read(void *ctx, uint64_t bus_addr, void *dst, size_t len)
{
    const struct amp_cde_mmio *m = ctx;
    const volatile uint8_t *src = (const volatile uint8_t *)(uintptr_t)(bus_addr - m->bus_offset);
    uint8_t *out = dst;
    size_t i;

    for (i = 0; i < len; i++) {
        out[i] = src[i];
    }
    AMP_CDE_RMB();
}

static void mmio_mem_write(void *ctx, uint64_t bus_addr, const void *src, size_t len)
{
    const struct amp_cde_mmio *m = ctx;
    volatile uint8_t *dst = (volatile uint8_t *)(uintptr_t)(bus_addr - m->bus_offset);
    const uint8_t *in = src;
    size_t i;

    for (i = 0; i < len; i++) {
        dst[i] = in[i];
    }
}

static void mmio_wait(void *ctx, uint32_t core_cycles)
{
    uint32_t start;
    uint32_t now;

    (void)mmio_reg_read(ctx, AMP_CDE_GLOBAL_OFF(CYCLE_LO), &start);
    do {
        (void)mmio_reg_read(ctx, AMP_CDE_GLOBAL_OFF(CYCLE_LO), &now);
    } while ((uint32_t)(now - start) < core_cycles);
}

void amp_cde_mmio_bus(struct amp_cde_bus *bus, struct amp_cde_mmio *mmio, volatile void *base,
                      uintptr_t bus_offset)
{
    mmio->base = (volatile uint8_t *)base;
    mmio->bus_offset = bus_offset;
    bus->ctx = mmio;
    bus->reg_read = mmio_reg_read;
    bus->reg_write = mmio_reg_write;
    bus->mem_read = mmio_mem_read;
    bus->mem_write = mmio_mem_write;
    bus->wait = mmio_wait;
}

/* Registers ----------------------------------------------------------------------------- */

int amp_cde_reg_read(const struct amp_cde_dev *dev, uint32_t offset, uint32_t *value)
{
    if (dev->bus->reg_read(dev->bus->ctx, offset, value) != 0) {
        return AMP_CDE_ERR_BUS;
    }
    return AMP_CDE_OK;
}

int amp_cde_reg_write(const struct amp_cde_dev *dev, uint32_t offset, uint32_t value)
{
    if (dev->bus->reg_write(dev->bus->ctx, offset, value) != 0) {
        return AMP_CDE_ERR_BUS;
    }
    return AMP_CDE_OK;
}

static uint32_t field(uint32_t val, uint32_t mask, uint32_t pos)
{
    return (val & mask) >> pos;
}

#define AMP_CDE_TRY(call)                                                                      \
    do {                                                                                       \
        int rc_ = (call);                                                                      \
        if (rc_ != AMP_CDE_OK) {                                                               \
            return rc_;                                                                        \
        }                                                                                      \
    } while (0)

int amp_cde_init(struct amp_cde_dev *dev, const struct amp_cde_bus *bus)
{
    uint32_t id;
    uint32_t caps0;
    uint32_t caps1;

    dev->bus = bus;
    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_GLOBAL_OFF(ID), &id));
    if (id != AMP_CDE_BLOCK_ID) {
        return AMP_CDE_ERR_ID;
    }
    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_GLOBAL_OFF(CAPS0), &caps0));
    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_GLOBAL_OFF(CAPS1), &caps1));
    dev->num_queues = field(caps0, AMP_GLOBAL_REGS__CAPS0__QUEUES_bm,
                            AMP_GLOBAL_REGS__CAPS0__QUEUES_bp);
    dev->num_cmp_lanes = field(caps0, AMP_GLOBAL_REGS__CAPS0__CMP_LANES_bm,
                               AMP_GLOBAL_REGS__CAPS0__CMP_LANES_bp);
    dev->num_inf_lanes = field(caps0, AMP_GLOBAL_REGS__CAPS0__INF_LANES_bm,
                               AMP_GLOBAL_REGS__CAPS0__INF_LANES_bp);
    dev->num_counters = field(caps1, AMP_GLOBAL_REGS__CAPS1__PERF_COUNTERS_bm,
                              AMP_GLOBAL_REGS__CAPS1__PERF_COUNTERS_bp);
    return amp_cde_reg_write(dev, AMP_CDE_GLOBAL_OFF(CTRL), AMP_GLOBAL_REGS__CTRL__ENABLE_bm);
}

/* Queues -------------------------------------------------------------------------------- */

int amp_cde_queue_init(struct amp_cde_dev *dev, struct amp_cde_ring *ring, uint32_t queue,
                       uint64_t bus_addr, uint32_t log2_entries, uint32_t prio_class,
                       uint32_t weight)
{
    uint32_t head;
    uint32_t qctrl;

    if (queue >= dev->num_queues || log2_entries < AMP_CDE_RING_LOG2_MIN ||
        log2_entries > AMP_CDE_RING_LOG2_MAX || (bus_addr % AMP_CDE_RING_ALIGN) != 0 ||
        (bus_addr & ~AMP_CDE_ADDR_MASK) != 0 || weight > AMP_CDE_WEIGHT_MAX || prio_class > 1) {
        return AMP_CDE_ERR_ARG;
    }
    ring->bus_addr = bus_addr;
    ring->queue = queue;
    ring->log2_entries = log2_entries;

    /* The ring registers may change only while the queue is disabled. */
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, QCTRL), 0));
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, RING_BASE_LO),
                                  (uint32_t)bus_addr));
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, RING_BASE_HI),
                                  (uint32_t)(bus_addr >> 32)));
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, RING_SIZE), log2_entries));
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, MSI_CTRL), 0));

    /* The head restarts where the queue manager left it; software continues from there. */
    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_QUEUE_OFF(queue, QHEAD), &head));
    ring->tail = head & ((1u << log2_entries) - 1u);

    qctrl = AMP_QUEUE_REGS__QCTRL__ENABLE_bm;
    qctrl |= (prio_class << AMP_QUEUE_REGS__QCTRL__PRIO_bp) & AMP_QUEUE_REGS__QCTRL__PRIO_bm;
    qctrl |= (weight << AMP_QUEUE_REGS__QCTRL__WEIGHT_bp) & AMP_QUEUE_REGS__QCTRL__WEIGHT_bm;
    return amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, QCTRL), qctrl);
}

int amp_cde_queue_msi(struct amp_cde_dev *dev, uint32_t queue, uint64_t addr, uint32_t data,
                      int enable)
{
    if (queue >= dev->num_queues || (addr % AMP_CDE_MSI_ALIGN) != 0 ||
        (addr & ~AMP_CDE_ADDR_MASK) != 0) {
        return AMP_CDE_ERR_ARG;
    }
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, MSI_ADDR_LO), (uint32_t)addr));
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, MSI_ADDR_HI),
                                  (uint32_t)(addr >> 32)));
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, MSI_DATA), data));
    return amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(queue, MSI_CTRL),
                             enable ? AMP_QUEUE_REGS__MSI_CTRL__ENABLE_bm : 0u);
}

int amp_cde_queue_check(struct amp_cde_dev *dev, const struct amp_cde_ring *ring)
{
    uint32_t qstatus;

    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_QUEUE_OFF(ring->queue, QSTATUS), &qstatus));
    if ((qstatus & (AMP_QUEUE_REGS__QSTATUS__FAULT_bm | AMP_QUEUE_REGS__QSTATUS__DB_OVF_bm)) != 0) {
        return AMP_CDE_ERR_QUEUE;
    }
    return AMP_CDE_OK;
}

/* Descriptors --------------------------------------------------------------------------- */

void amp_cde_desc_nop(struct amp_cde_desc *d, uint64_t cmpl_addr, uint32_t job_id)
{
    memset(d, 0, sizeof(*d));
    d->opcode = AMP_CDE_OP_NOP;
    d->cmpl_addr = cmpl_addr;
    d->job_id = job_id;
}

void amp_cde_desc_compress(struct amp_cde_desc *d, enum amp_cde_format fmt,
                           enum amp_cde_level level, enum amp_cde_huff huff, uint32_t lanes,
                           uint32_t prime_len, uint64_t src_addr, uint32_t src_len,
                           uint64_t dst_addr, uint32_t dst_cap, uint64_t cmpl_addr,
                           uint32_t job_id)
{
    amp_cde_desc_nop(d, cmpl_addr, job_id);
    d->opcode = AMP_CDE_OP_COMPRESS;
    d->format = (uint8_t)fmt;
    d->level = (uint8_t)level;
    d->huff = (uint8_t)huff;
    d->lanes = (uint8_t)lanes;
    d->prime_len = (uint16_t)prime_len;
    d->src_addr = src_addr;
    d->src_len = src_len;
    d->dst_addr = dst_addr;
    d->dst_cap = dst_cap;
}

void amp_cde_desc_decompress(struct amp_cde_desc *d, enum amp_cde_format fmt,
                             uint64_t src_addr, uint32_t src_len, uint64_t dst_addr,
                             uint32_t dst_cap, uint64_t cmpl_addr, uint32_t job_id)
{
    amp_cde_desc_nop(d, cmpl_addr, job_id);
    d->opcode = AMP_CDE_OP_DECOMPRESS;
    d->format = (uint8_t)fmt;
    d->src_addr = src_addr;
    d->src_len = src_len;
    d->dst_addr = dst_addr;
    d->dst_cap = dst_cap;
}

int amp_cde_desc_gather(struct amp_cde_dev *dev, struct amp_cde_desc *d, uint64_t list_addr,
                        const struct amp_cde_gather_entry *entries, uint32_t count)
{
    uint64_t total = 0;
    uint32_t i;

    if (count == 0 || count > AMP_CDE_GATHER_MAX || (list_addr & ~AMP_CDE_ADDR_MASK) != 0) {
        return AMP_CDE_ERR_ARG;
    }
    for (i = 0; i < count; i++) {
        struct amp_cde_gather_entry e = entries[i];

        if ((e.addr & ~AMP_CDE_ADDR_MASK) != 0) {
            return AMP_CDE_ERR_ARG;
        }
        e.reserved = 0;
        total += e.len;
        dev->bus->mem_write(dev->bus->ctx, list_addr + 16u * (uint64_t)i, &e, sizeof(e));
    }
    if (total > UINT32_MAX) {
        return AMP_CDE_ERR_ARG;
    }
    d->flags |= AMP_CDE_FLAG_GATHER;
    d->src_addr = list_addr;
    d->src_len = (uint32_t)total;
    d->gather_count = (uint16_t)count;
    return AMP_CDE_OK;
}

int amp_cde_desc_stream(struct amp_cde_desc *d, enum amp_cde_stream_pos pos,
                        uint64_t ctx_addr)
{
    static const uint8_t pos_flags[] = {0u, AMP_CDE_FLAG_FIRST, AMP_CDE_FLAG_MIDDLE,
                                        AMP_CDE_FLAG_LAST};
    const uint8_t stream_bits = AMP_CDE_FLAG_FIRST | AMP_CDE_FLAG_MIDDLE | AMP_CDE_FLAG_LAST;

    if ((unsigned)pos > AMP_CDE_POS_LAST || d->opcode != AMP_CDE_OP_DECOMPRESS ||
        (pos != AMP_CDE_POS_WHOLE && ((ctx_addr % AMP_CDE_CTX_ALIGN) != 0 ||
                                      (ctx_addr & ~AMP_CDE_ADDR_MASK) != 0))) {
        return AMP_CDE_ERR_ARG;
    }
    d->flags = (uint8_t)((d->flags & ~stream_bits) | pos_flags[pos]);
    d->ctx_addr = pos == AMP_CDE_POS_WHOLE ? 0u : ctx_addr;
    return AMP_CDE_OK;
}

void amp_cde_desc_irq(struct amp_cde_desc *d)
{
    d->flags |= AMP_CDE_FLAG_IRQ;
}

/* Posting and completion ---------------------------------------------------------------- */

int amp_cde_post(struct amp_cde_dev *dev, struct amp_cde_ring *ring,
                 const struct amp_cde_desc *d)
{
    static const struct amp_cde_cmpl cleared;
    uint32_t mask = (1u << ring->log2_entries) - 1u;
    uint32_t head;

    if ((d->cmpl_addr % AMP_CDE_CMPL_ALIGN) != 0) {
        return AMP_CDE_ERR_ARG;
    }
    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_QUEUE_OFF(ring->queue, QHEAD), &head));
    /* At most 2**log2_entries - 1 descriptors may be posted. */
    if (((ring->tail + 1u) & mask) == (head & mask)) {
        return AMP_CDE_ERR_FULL;
    }
    /* The record starts cleared, so its valid flag shows when the block has written it. */
    dev->bus->mem_write(dev->bus->ctx, d->cmpl_addr, &cleared, sizeof(cleared));
    dev->bus->mem_write(dev->bus->ctx, ring->bus_addr + sizeof(*d) * (uint64_t)ring->tail, d,
                        sizeof(*d));
    ring->tail = (ring->tail + 1u) & mask;
    return AMP_CDE_OK;
}

int amp_cde_doorbell(struct amp_cde_dev *dev, const struct amp_cde_ring *ring)
{
    return amp_cde_reg_write(dev, AMP_CDE_QUEUE_OFF(ring->queue, QTAIL), ring->tail);
}

int amp_cde_wait(struct amp_cde_dev *dev, uint64_t cmpl_addr, struct amp_cde_cmpl *out,
                 uint32_t max_polls, uint32_t poll_cycles)
{
    uint32_t i;
    uint8_t flags;

    for (i = 0; i < max_polls; i++) {
        dev->bus->mem_read(dev->bus->ctx, cmpl_addr + offsetof(struct amp_cde_cmpl, flags),
                           &flags, sizeof(flags));
        if ((flags & AMP_CDE_CMPL_FLAG_VALID) != 0) {
            /* The rest of the record is read only after the valid flag. */
            dev->bus->mem_read(dev->bus->ctx, cmpl_addr, out, sizeof(*out));
            return AMP_CDE_OK;
        }
        dev->bus->wait(dev->bus->ctx, poll_cycles);
    }
    return AMP_CDE_ERR_TIMEOUT;
}

/* Performance counters ------------------------------------------------------------------ */

int amp_cde_perf_select(struct amp_cde_dev *dev, uint32_t counter, uint32_t event,
                        uint32_t lane, uint32_t sub)
{
    uint32_t sel;

    if (counter >= dev->num_counters) {
        return AMP_CDE_ERR_ARG;
    }
    sel = (event << AMP_PERF_REGS__PERF_SEL__EVENT_bp) & AMP_PERF_REGS__PERF_SEL__EVENT_bm;
    sel |= (lane << AMP_PERF_REGS__PERF_SEL__LANE_bp) & AMP_PERF_REGS__PERF_SEL__LANE_bm;
    sel |= (sub << AMP_PERF_REGS__PERF_SEL__SUB_bp) & AMP_PERF_REGS__PERF_SEL__SUB_bm;
    return amp_cde_reg_write(dev, (uint32_t)AMP_CDE_PERF_SEL_OFF(counter), sel);
}

int amp_cde_perf_ctrl(struct amp_cde_dev *dev, uint32_t ctrl)
{
    return amp_cde_reg_write(dev, AMP_CDE_PERF_OFF(PERF_CTRL), ctrl);
}

int amp_cde_perf_read(struct amp_cde_dev *dev, uint32_t counter, uint64_t *value)
{
    uint32_t lo;
    uint32_t hi;

    if (counter >= dev->num_counters) {
        return AMP_CDE_ERR_ARG;
    }
    AMP_CDE_TRY(amp_cde_reg_read(dev, (uint32_t)AMP_CDE_PERF_CNT_OFF(counter, LO), &lo));
    AMP_CDE_TRY(amp_cde_reg_read(dev, (uint32_t)AMP_CDE_PERF_CNT_OFF(counter, HI), &hi));
    *value = ((uint64_t)hi << 32) | lo;
    return AMP_CDE_OK;
}

/* Trace --------------------------------------------------------------------------------- */

int amp_cde_trace_ring(struct amp_cde_dev *dev, uint64_t base, uint32_t log2_entries)
{
    if ((base % AMP_CDE_RING_ALIGN) != 0 || (base & ~AMP_CDE_ADDR_MASK) != 0 ||
        log2_entries > (AMP_TRACE_REGS__TRACE_RING_SIZE__LOG2_ENTRIES_bm >>
                        AMP_TRACE_REGS__TRACE_RING_SIZE__LOG2_ENTRIES_bp)) {
        return AMP_CDE_ERR_ARG;
    }
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_TRACE_OFF(TRACE_RING_BASE_LO), (uint32_t)base));
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_TRACE_OFF(TRACE_RING_BASE_HI),
                                  (uint32_t)(base >> 32)));
    return amp_cde_reg_write(dev, AMP_CDE_TRACE_OFF(TRACE_RING_SIZE), log2_entries);
}

int amp_cde_trace_trigger(struct amp_cde_dev *dev, uint32_t kind, uint32_t value)
{
    uint32_t trig;

    trig = (kind << AMP_TRACE_REGS__TRACE_TRIG__KIND_bp) & AMP_TRACE_REGS__TRACE_TRIG__KIND_bm;
    trig |= (value << AMP_TRACE_REGS__TRACE_TRIG__VALUE_bp) & AMP_TRACE_REGS__TRACE_TRIG__VALUE_bm;
    return amp_cde_reg_write(dev, AMP_CDE_TRACE_OFF(TRACE_TRIG), trig);
}

int amp_cde_trace_ctrl(struct amp_cde_dev *dev, uint32_t ctrl)
{
    return amp_cde_reg_write(dev, AMP_CDE_TRACE_OFF(TRACE_CTRL), ctrl);
}

int amp_cde_trace_read(struct amp_cde_dev *dev, uint32_t index, uint64_t *value)
{
    uint32_t lo;
    uint32_t hi;

    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_TRACE_OFF(TRACE_RD_IDX), index));
    /* The low half first: its read latches the high half. */
    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_TRACE_OFF(TRACE_RD_DATA_LO), &lo));
    AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_TRACE_OFF(TRACE_RD_DATA_HI), &hi));
    *value = ((uint64_t)hi << 32) | lo;
    return AMP_CDE_OK;
}

/* Debug --------------------------------------------------------------------------------- */

int amp_cde_dbg_halt(struct amp_cde_dev *dev, uint32_t mode)
{
    return amp_cde_reg_write(dev, AMP_CDE_DBG_OFF(DBG_HALT),
                             (mode << AMP_DBG_REGS__DBG_HALT__MODE_bp) &
                                 AMP_DBG_REGS__DBG_HALT__MODE_bm);
}

int amp_cde_dbg_step(struct amp_cde_dev *dev)
{
    return amp_cde_reg_write(dev, AMP_CDE_DBG_OFF(DBG_STEP), AMP_DBG_REGS__DBG_STEP__STEP_bm);
}

int amp_cde_dbg_wait_halted(struct amp_cde_dev *dev, uint32_t *where, uint32_t max_polls,
                            uint32_t poll_cycles)
{
    uint32_t status;
    uint32_t i;

    for (i = 0; i < max_polls; i++) {
        AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_DBG_OFF(DBG_STATUS), &status));
        if ((status & AMP_DBG_REGS__DBG_STATUS__HALTED_bm) != 0) {
            *where = field(status, AMP_DBG_REGS__DBG_STATUS__WHERE_bm,
                           AMP_DBG_REGS__DBG_STATUS__WHERE_bp);
            return AMP_CDE_OK;
        }
        dev->bus->wait(dev->bus->ctx, poll_cycles);
    }
    return AMP_CDE_ERR_TIMEOUT;
}

int amp_cde_dbg_win_read(struct amp_cde_dev *dev, uint32_t target, uint32_t lane,
                         uint32_t addr, uint32_t *words, uint32_t count)
{
    uint32_t sel;
    uint32_t i;

    sel = (target << AMP_DBG_REGS__DBG_WIN_SEL__TARGET_bp) & AMP_DBG_REGS__DBG_WIN_SEL__TARGET_bm;
    sel |= (lane << AMP_DBG_REGS__DBG_WIN_SEL__LANE_bp) & AMP_DBG_REGS__DBG_WIN_SEL__LANE_bm;
    AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_DBG_OFF(DBG_WIN_SEL), sel));
    for (i = 0; i < count; i++) {
        AMP_CDE_TRY(amp_cde_reg_write(dev, AMP_CDE_DBG_OFF(DBG_WIN_ADDR),
                                      (addr + i) & AMP_DBG_REGS__DBG_WIN_ADDR__ADDR_bm));
        AMP_CDE_TRY(amp_cde_reg_read(dev, AMP_CDE_DBG_OFF(DBG_WIN_DATA), &words[i]));
    }
    return AMP_CDE_OK;
}
