/*
 * Amphora-CDE minimal driver (see amp_cde.h).
 *
 * Register offsets come from the generated structures with offsetof; every access is one
 * aligned 32-bit volatile load or store through the window base. The generated structures are
 * packed, and a compiler may split an access through a packed member on a target without
 * unaligned loads, so the driver never dereferences them.
 */
#include "amp_cde.h"

#include <string.h>

#define AMP_CDE_BLOCK_ID 0x414d5043u
#define AMP_CDE_RING_LOG2_MIN 1u
#define AMP_CDE_RING_LOG2_MAX 15u
#define AMP_CDE_RING_ALIGN 64u
#define AMP_CDE_WEIGHT_MAX 15u

#define AMP_CDE_GLOBAL_OFF(reg) \
    (offsetof(amp_cde_regs_t, GLOBAL) + offsetof(amp_global_regs_t, reg))
#define AMP_CDE_QUEUE_OFF(q, reg)                                                                \
    (offsetof(amp_cde_regs_t, QM) + offsetof(amp_qm_regs_t, QUEUE) +                            \
     (size_t)(q) * sizeof(amp_queue_regs__stride40_t) + offsetof(amp_queue_regs__stride40_t, reg))

static uint32_t rd32(const struct amp_cde_dev *dev, size_t off)
{
    return *(volatile const uint32_t *)(const volatile void *)(dev->base + off);
}

static void wr32(const struct amp_cde_dev *dev, size_t off, uint32_t val)
{
    *(volatile uint32_t *)(volatile void *)(dev->base + off) = val;
}

static uint32_t field(uint32_t val, uint32_t mask, uint32_t pos)
{
    return (val & mask) >> pos;
}

int amp_cde_init(struct amp_cde_dev *dev, volatile void *base)
{
    uint32_t caps0;

    dev->base = (volatile uint8_t *)base;
    if (rd32(dev, AMP_CDE_GLOBAL_OFF(ID)) != AMP_CDE_BLOCK_ID) {
        return AMP_CDE_ERR_ID;
    }
    caps0 = rd32(dev, AMP_CDE_GLOBAL_OFF(CAPS0));
    dev->num_queues = field(caps0, AMP_GLOBAL_REGS__CAPS0__QUEUES_bm,
                            AMP_GLOBAL_REGS__CAPS0__QUEUES_bp);
    wr32(dev, AMP_CDE_GLOBAL_OFF(CTRL), AMP_GLOBAL_REGS__CTRL__ENABLE_bm);
    return AMP_CDE_OK;
}

int amp_cde_queue_init(struct amp_cde_dev *dev, struct amp_cde_ring *ring, uint32_t queue,
                       struct amp_cde_desc *desc, uint64_t bus_addr, uint32_t log2_entries,
                       uint32_t prio_class, uint32_t weight)
{
    uint32_t qctrl;

    if (queue >= dev->num_queues || log2_entries < AMP_CDE_RING_LOG2_MIN ||
        log2_entries > AMP_CDE_RING_LOG2_MAX || (bus_addr % AMP_CDE_RING_ALIGN) != 0 ||
        weight > AMP_CDE_WEIGHT_MAX || prio_class > 1) {
        return AMP_CDE_ERR_ARG;
    }
    ring->desc = desc;
    ring->bus_addr = bus_addr;
    ring->queue = queue;
    ring->log2_entries = log2_entries;

    /* The ring registers may change only while the queue is disabled. */
    wr32(dev, AMP_CDE_QUEUE_OFF(queue, QCTRL), 0);
    wr32(dev, AMP_CDE_QUEUE_OFF(queue, RING_BASE_LO), (uint32_t)bus_addr);
    wr32(dev, AMP_CDE_QUEUE_OFF(queue, RING_BASE_HI), (uint32_t)(bus_addr >> 32));
    wr32(dev, AMP_CDE_QUEUE_OFF(queue, RING_SIZE), log2_entries);
    wr32(dev, AMP_CDE_QUEUE_OFF(queue, MSI_CTRL), 0);

    /* The head restarts where the queue manager left it; software continues from there. */
    ring->tail = rd32(dev, AMP_CDE_QUEUE_OFF(queue, QHEAD)) & ((1u << log2_entries) - 1u);

    qctrl = AMP_QUEUE_REGS__QCTRL__ENABLE_bm;
    qctrl |= (prio_class << AMP_QUEUE_REGS__QCTRL__PRIO_bp) & AMP_QUEUE_REGS__QCTRL__PRIO_bm;
    qctrl |= (weight << AMP_QUEUE_REGS__QCTRL__WEIGHT_bp) & AMP_QUEUE_REGS__QCTRL__WEIGHT_bm;
    wr32(dev, AMP_CDE_QUEUE_OFF(queue, QCTRL), qctrl);
    return AMP_CDE_OK;
}

int amp_cde_post(struct amp_cde_dev *dev, struct amp_cde_ring *ring,
                 const struct amp_cde_desc *d)
{
    uint32_t mask = (1u << ring->log2_entries) - 1u;
    uint32_t head = rd32(dev, AMP_CDE_QUEUE_OFF(ring->queue, QHEAD)) & mask;

    /* At most 2**log2_entries - 1 descriptors may be posted. */
    if (((ring->tail + 1u) & mask) == head) {
        return AMP_CDE_ERR_FULL;
    }
    memcpy(&ring->desc[ring->tail], d, sizeof(*d));
    ring->tail = (ring->tail + 1u) & mask;
    return AMP_CDE_OK;
}

void amp_cde_doorbell(struct amp_cde_dev *dev, const struct amp_cde_ring *ring)
{
    /* The descriptors must reach memory before the block can see the new tail. */
    AMP_CDE_WMB();
    wr32(dev, AMP_CDE_QUEUE_OFF(ring->queue, QTAIL), ring->tail);
}

int amp_cde_poll(const volatile struct amp_cde_cmpl *c, uint32_t max_polls)
{
    uint32_t i;

    for (i = 0; i < max_polls; i++) {
        if ((c->flags & AMP_CDE_CMPL_FLAG_VALID) != 0) {
            /* The rest of the record is read only after the valid flag. */
            AMP_CDE_RMB();
            return AMP_CDE_OK;
        }
    }
    return AMP_CDE_ERR_TIMEOUT;
}

int amp_cde_queue_check(struct amp_cde_dev *dev, const struct amp_cde_ring *ring)
{
    uint32_t qstatus = rd32(dev, AMP_CDE_QUEUE_OFF(ring->queue, QSTATUS));

    if ((qstatus & (AMP_QUEUE_REGS__QSTATUS__FAULT_bm | AMP_QUEUE_REGS__QSTATUS__DB_OVF_bm)) != 0) {
        return AMP_CDE_ERR_QUEUE;
    }
    return AMP_CDE_OK;
}
