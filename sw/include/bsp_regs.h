/* Bowsprit endpoint registers */

#ifndef BSP_REGS_H
#define BSP_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define BSP_STATIC_ASSERT(cond, text) static_assert(cond, text)
extern "C" {
#else
#define BSP_STATIC_ASSERT(cond, text) _Static_assert(cond, text)
#endif

#define BSP_PACKED __attribute__((packed))

/* Sizes */
#define BSP_NUM_FUNC 64u
#define BSP_NUM_VF 63u
#define BSP_QUEUES_PER_FUNC 16u
#define BSP_NUM_QUEUE (BSP_NUM_FUNC * BSP_QUEUES_PER_FUNC)
#define BSP_NUM_TAG 256u
#define BSP_NUM_WALK_TAG 8u
#define BSP_NUM_FETCH_TAG 32u
#define BSP_NUM_DATA_TAG (BSP_NUM_TAG - BSP_NUM_WALK_TAG - BSP_NUM_FETCH_TAG)
#define BSP_FIRST_FETCH_TAG BSP_NUM_WALK_TAG
#define BSP_FIRST_DATA_TAG (BSP_NUM_WALK_TAG + BSP_NUM_FETCH_TAG)
#define BSP_NUM_LINE 1024u
#define BSP_LINE_BYTES 64u
#define BSP_NUM_SLOT 512u
#define BSP_SLOT_MIN_PER_FUNC 4u
#define BSP_SLOT_MAX_PER_FUNC 64u
#define BSP_FETCH_MAX_PER_FUNC 4u
#define BSP_FETCH_MAX_DESC 8u
#define BSP_MAX_REQ_BYTES 512u
#define BSP_MSIX_VECTORS 16u
#define BSP_FAULT_LOG_DEPTH 32u
#define BSP_INV_QUEUE_DEPTH 8u
#define BSP_NP_CREDITS 8u
#define BSP_TIMEOUT_TICK_CYCLES 256u
#define BSP_MIN_RING_LOG2 3u
#define BSP_MAX_RING_LOG2 15u
#define BSP_IOVA_BITS 39u
#define BSP_PHYS_ADDR_BITS 52u
#define BSP_DEV_ADDR_BITS 48u
#define BSP_PAGE_SHIFT 12u
#define BSP_BLOCK_ID 0x42535001u

/* BARs */
#define BSP_BAR_FUNC 0u
#define BSP_BAR_MGMT 2u
#define BSP_BAR_BYTES 0x10000u

/* Function BAR, every function */
#define BSP_FN_QUEUE_BASE 0x0000u
#define BSP_FN_QUEUE_STRIDE 0x40u
#define BSP_QR_DESC_BASE 0x00u
#define BSP_QR_CPL_BASE 0x08u
#define BSP_QR_CTRL 0x10u
#define BSP_QR_STATUS 0x14u
#define BSP_QR_HEAD 0x18u
#define BSP_QR_TAIL 0x1cu
#define BSP_FN_DOORBELL_BASE 0x1000u
#define BSP_FN_DOORBELL_STRIDE 0x8u
#define BSP_FN_MSIX_TABLE 0x2000u
#define BSP_MSIX_ENTRY_STRIDE 0x10u
#define BSP_MSIX_ADDR_LO 0x0u
#define BSP_MSIX_ADDR_HI 0x4u
#define BSP_MSIX_DATA 0x8u
#define BSP_MSIX_VECTOR_CTRL 0xcu
#define BSP_FN_MSIX_PBA 0x3000u
#define BSP_FN_FAULT 0x4000u
#define BSP_FN_INFO 0x4008u

/* Ring bases */
#define BSP_QR_DESC_BASE_MASK 0xffffffffffffff00ull
#define BSP_QR_CPL_BASE_MASK 0xffffffffffffff00ull

/* Queue control */
#define BSP_QC_ENABLE_BIT 0u
#define BSP_QC_ENABLE (1u << BSP_QC_ENABLE_BIT)
#define BSP_QC_LOG2_SIZE_SHIFT 4u
#define BSP_QC_LOG2_SIZE_MASK (0xfu << BSP_QC_LOG2_SIZE_SHIFT)
#define BSP_QC_VECTOR_SHIFT 8u
#define BSP_QC_VECTOR_MASK (0xfu << BSP_QC_VECTOR_SHIFT)
#define BSP_QC_RESTART_BIT 16u
#define BSP_QC_RESTART (1u << BSP_QC_RESTART_BIT)
#define BSP_QC_RESET 0x00000030u

/* Queue status */
#define BSP_QS_HALTED (1u << 0)
#define BSP_QS_BUSY (1u << 1)
#define BSP_QS_ERROR_SHIFT 8u
#define BSP_QS_ERROR_MASK (0xffu << BSP_QS_ERROR_SHIFT)

/* Ring positions */
#define BSP_QR_INDEX_MASK 0xffffu

/* MSI-X vector control and PBA */
#define BSP_MSIX_MASKED (1u << 0)
#define BSP_MSIX_ADDR_LO_MASK 0xfffffffcu
#define BSP_MSIX_PBA_MASK 0xffffu

/* Function info */
#define BSP_FI_FUNC_SHIFT 0u
#define BSP_FI_FUNC_MASK (0xffu << BSP_FI_FUNC_SHIFT)
#define BSP_FI_VF (1u << 8)

/* Fault status, one bit per kind */
#define BSP_FAULT_BIT(kind) (1u << (kind))
#define BSP_FAULT_STATUS_MASK 0x7fffu

/* Management BAR, PF only */
#define BSP_MG_ID 0x0000u
#define BSP_MG_STATUS 0x0004u
#define BSP_MG_CPL_TIMEOUT 0x0008u
#define BSP_MG_INV_ADDR 0x0010u
#define BSP_MG_INV_CMD 0x0018u
#define BSP_MG_INV_STATUS 0x001cu
#define BSP_MG_FAULT_LOG 0x0020u
#define BSP_MG_FAULT_OVERFLOW 0x0028u
#define BSP_MG_PF_VECTOR 0x0030u
#define BSP_MG_FUNC_BASE 0x1000u
#define BSP_MG_FUNC_STRIDE 0x40u
#define BSP_MF_WEIGHT 0x00u
#define BSP_MF_TAG_QUOTA 0x04u
#define BSP_MF_LINE_QUOTA 0x08u
#define BSP_MF_APER_BASE 0x10u
#define BSP_MF_APER_SIZE 0x18u
#define BSP_MF_XLAT_ROOT 0x20u
#define BSP_MF_XLAT_CTRL 0x28u
#define BSP_MF_FAULT 0x30u

/* Global status */
#define BSP_MS_QUOTA_OVERCOMMIT (1u << 0)

/* Completion timeout, in ticks of 256 cycles */
#define BSP_CT_TICKS_MASK 0xffffu
#define BSP_CT_RESET 0x4000u

/* Invalidation address, command and status */
#define BSP_INV_ADDR_MASK 0xfffffffffffff000ull
#define BSP_IC_SCOPE_SHIFT 0u
#define BSP_IC_SCOPE_MASK (0x3u << BSP_IC_SCOPE_SHIFT)
#define BSP_IC_FUNC_SHIFT 8u
#define BSP_IC_FUNC_MASK (0x3fu << BSP_IC_FUNC_SHIFT)
#define BSP_IC_PAGES_SHIFT 16u
#define BSP_IC_PAGES_MASK (0xffffu << BSP_IC_PAGES_SHIFT)
#define BSP_IS_CREDITS_SHIFT 0u
#define BSP_IS_CREDITS_MASK (0xfu << BSP_IS_CREDITS_SHIFT)
#define BSP_IS_DONE_SHIFT 8u
#define BSP_IS_DONE_MASK (0xffu << BSP_IS_DONE_SHIFT)
#define BSP_IS_OVERFLOW (1u << 16)

#define BSP_INV_RANGE 0u
#define BSP_INV_FUNC 1u
#define BSP_INV_ALL 2u

/* Fault log entry */
#define BSP_FL_KIND_SHIFT 0u
#define BSP_FL_KIND_MASK (0xfull << BSP_FL_KIND_SHIFT)
#define BSP_FL_FUNC_SHIFT 4u
#define BSP_FL_FUNC_MASK (0x3full << BSP_FL_FUNC_SHIFT)
#define BSP_FL_QUEUE_SHIFT 10u
#define BSP_FL_QUEUE_MASK (0xfull << BSP_FL_QUEUE_SHIFT)
#define BSP_FL_VALID (1ull << 15)
#define BSP_FL_ADDR_SHIFT 16u
#define BSP_FL_ADDR_MASK (0xffffffffffffull << BSP_FL_ADDR_SHIFT)

/* PF vectors */
#define BSP_PV_INV_VECTOR_SHIFT 0u
#define BSP_PV_INV_VECTOR_MASK (0xfu << BSP_PV_INV_VECTOR_SHIFT)
#define BSP_PV_INV_ENABLE (1u << 4)
#define BSP_PV_FAULT_VECTOR_SHIFT 8u
#define BSP_PV_FAULT_VECTOR_MASK (0xfu << BSP_PV_FAULT_VECTOR_SHIFT)
#define BSP_PV_FAULT_ENABLE (1u << 12)

/* Per-function weight and quotas */
#define BSP_MF_WEIGHT_MASK 0xffu
#define BSP_MF_WEIGHT_RESET 1u
#define BSP_TQ_MIN_SHIFT 0u
#define BSP_TQ_MIN_MASK (0xffu << BSP_TQ_MIN_SHIFT)
#define BSP_TQ_MAX_SHIFT 16u
#define BSP_TQ_MAX_MASK (0xffu << BSP_TQ_MAX_SHIFT)
#define BSP_TQ_RESET ((BSP_NUM_DATA_TAG << BSP_TQ_MAX_SHIFT) | 2u)
#define BSP_LQ_MIN_SHIFT 0u
#define BSP_LQ_MIN_MASK (0x7ffu << BSP_LQ_MIN_SHIFT)
#define BSP_LQ_MAX_SHIFT 16u
#define BSP_LQ_MAX_MASK (0x7ffu << BSP_LQ_MAX_SHIFT)
#define BSP_LQ_RESET ((BSP_NUM_LINE << BSP_LQ_MAX_SHIFT) | 8u)

/* Per-function aperture and translation */
#define BSP_APER_MASK 0x0000fffffffff000ull
#define BSP_XLAT_ROOT_MASK 0x000ffffffffff000ull
#define BSP_XC_BYPASS (1u << 0)
#define BSP_XC_LEAF_CAP_SHIFT 8u
#define BSP_XC_LEAF_CAP_MASK (0xffu << BSP_XC_LEAF_CAP_SHIFT)
#define BSP_XC_LARGE_CAP_SHIFT 16u
#define BSP_XC_LARGE_CAP_MASK (0xffu << BSP_XC_LARGE_CAP_SHIFT)
#define BSP_XC_UPPER_CAP_SHIFT 24u
#define BSP_XC_UPPER_CAP_MASK (0xffu << BSP_XC_UPPER_CAP_SHIFT)
#define BSP_XC_RESET 0u

/* Copy directions */
#define BSP_DIR_H2D 0u
#define BSP_DIR_D2H 1u

/* Completion record status */
#define BSP_ST_OK 0x00u
#define BSP_ST_DESC_ERR 0x01u
#define BSP_ST_XLAT_FAULT 0x02u
#define BSP_ST_APERTURE 0x03u
#define BSP_ST_CPL_UR 0x04u
#define BSP_ST_CPL_CA 0x05u
#define BSP_ST_POISON 0x06u
#define BSP_ST_TIMEOUT 0x07u
#define BSP_ST_AXI_ERR 0x08u
#define BSP_ST_GATE_DROP 0x09u

/* Fault kinds */
#define BSP_FK_MMIO 0u
#define BSP_FK_DOORBELL 1u
#define BSP_FK_DESC 2u
#define BSP_FK_XLAT 3u
#define BSP_FK_APERTURE 4u
#define BSP_FK_CPL_UNEXPECTED 5u
#define BSP_FK_CPL_UR 6u
#define BSP_FK_CPL_CA 7u
#define BSP_FK_CPL_POISON 8u
#define BSP_FK_CPL_TIMEOUT 9u
#define BSP_FK_AXI_RD 10u
#define BSP_FK_AXI_WR 11u
#define BSP_FK_GATE_DROP 12u
#define BSP_FK_QUEUE_HALT 13u
#define BSP_FK_MSIX_XLAT 14u

/* Descriptor, 32 bytes little-endian */
#define BSP_DC_DIR_SHIFT 0u
#define BSP_DC_DIR_MASK (0x3u << BSP_DC_DIR_SHIFT)
#define BSP_DC_IRQ (1u << 2)
#define BSP_DC_FENCE (1u << 3)
#define BSP_DC_RESERVED_MASK 0xfffffff0u

struct BSP_PACKED bsp_desc {
  uint64_t host_iova;
  uint64_t dev_off;
  uint32_t length;
  uint32_t ctrl;
  uint32_t cookie;
  uint32_t reserved;
};

BSP_STATIC_ASSERT(sizeof(struct bsp_desc) == 32, "descriptor is 32 bytes");
BSP_STATIC_ASSERT(offsetof(struct bsp_desc, ctrl) == 20, "control at byte 20");
BSP_STATIC_ASSERT(offsetof(struct bsp_desc, cookie) == 24, "cookie at byte 24");

/* Completion record, 16 bytes little-endian */
#define BSP_RF_PHASE (1u << 0)

struct BSP_PACKED bsp_record {
  uint32_t cookie;
  uint16_t index;
  uint8_t status;
  uint8_t flags;
  uint64_t reserved;
};

BSP_STATIC_ASSERT(sizeof(struct bsp_record) == 16, "record is 16 bytes");
BSP_STATIC_ASSERT(offsetof(struct bsp_record, status) == 6, "status at byte 6");
BSP_STATIC_ASSERT(offsetof(struct bsp_record, flags) == 7, "flags at byte 7");

#define BSP_DESC_BYTES 32u
#define BSP_RECORD_BYTES 16u

/* Translation table entry, 8 bytes little-endian */
#define BSP_PTE_VALID (1ull << 0)
#define BSP_PTE_READ (1ull << 1)
#define BSP_PTE_WRITE (1ull << 2)
#define BSP_PTE_LEAF (1ull << 3)
#define BSP_PTE_RSVD_LO_MASK 0x0000000000000ff0ull
#define BSP_PTE_PPN_SHIFT 12u
#define BSP_PTE_PPN_MASK 0x000ffffffffff000ull
#define BSP_PTE_RSVD_HI_MASK 0xfff0000000000000ull
#define BSP_PTE_ENTRIES 512u
#define BSP_PTE_BYTES 8u
#define BSP_TABLE_BYTES 4096u
#define BSP_LEVEL2_SHIFT 30u
#define BSP_LEVEL1_SHIFT 21u
#define BSP_LEVEL0_SHIFT 12u
#define BSP_LEVEL_INDEX_MASK 0x1ffu
#define BSP_WALK_READ_BYTES 64u

/* Function BAR offsets */
static inline uint32_t bsp_queue_reg(uint32_t queue, uint32_t reg)
{
  return BSP_FN_QUEUE_BASE + queue * BSP_FN_QUEUE_STRIDE + reg;
}

static inline uint32_t bsp_doorbell(uint32_t queue)
{
  return BSP_FN_DOORBELL_BASE + queue * BSP_FN_DOORBELL_STRIDE;
}

static inline uint32_t bsp_msix_reg(uint32_t vector, uint32_t field)
{
  return BSP_FN_MSIX_TABLE + vector * BSP_MSIX_ENTRY_STRIDE + field;
}

/* Management BAR offsets */
static inline uint32_t bsp_mgmt_func_reg(uint32_t func, uint32_t reg)
{
  return BSP_MG_FUNC_BASE + func * BSP_MG_FUNC_STRIDE + reg;
}

/* Register values */
static inline uint32_t bsp_queue_ctrl(uint32_t enable, uint32_t log2_size, uint32_t vector)
{
  return (enable ? BSP_QC_ENABLE : 0u) | ((log2_size << BSP_QC_LOG2_SIZE_SHIFT) & BSP_QC_LOG2_SIZE_MASK) |
         ((vector << BSP_QC_VECTOR_SHIFT) & BSP_QC_VECTOR_MASK);
}

static inline uint32_t bsp_queue_error(uint32_t status)
{
  return (status & BSP_QS_ERROR_MASK) >> BSP_QS_ERROR_SHIFT;
}

static inline uint32_t bsp_tag_quota(uint32_t minimum, uint32_t maximum)
{
  return ((minimum << BSP_TQ_MIN_SHIFT) & BSP_TQ_MIN_MASK) | ((maximum << BSP_TQ_MAX_SHIFT) & BSP_TQ_MAX_MASK);
}

static inline uint32_t bsp_line_quota(uint32_t minimum, uint32_t maximum)
{
  return ((minimum << BSP_LQ_MIN_SHIFT) & BSP_LQ_MIN_MASK) | ((maximum << BSP_LQ_MAX_SHIFT) & BSP_LQ_MAX_MASK);
}

static inline uint32_t bsp_xlat_ctrl(uint32_t bypass, uint32_t leaf_cap, uint32_t large_cap, uint32_t upper_cap)
{
  return (bypass ? BSP_XC_BYPASS : 0u) | ((leaf_cap << BSP_XC_LEAF_CAP_SHIFT) & BSP_XC_LEAF_CAP_MASK) |
         ((large_cap << BSP_XC_LARGE_CAP_SHIFT) & BSP_XC_LARGE_CAP_MASK) |
         ((upper_cap << BSP_XC_UPPER_CAP_SHIFT) & BSP_XC_UPPER_CAP_MASK);
}

static inline uint32_t bsp_inv_cmd(uint32_t scope, uint32_t func, uint32_t pages)
{
  uint32_t pages_less_one = pages ? pages - 1u : 0u;
  return ((scope << BSP_IC_SCOPE_SHIFT) & BSP_IC_SCOPE_MASK) | ((func << BSP_IC_FUNC_SHIFT) & BSP_IC_FUNC_MASK) |
         ((pages_less_one << BSP_IC_PAGES_SHIFT) & BSP_IC_PAGES_MASK);
}

static inline uint32_t bsp_inv_credits(uint32_t status)
{
  return (status & BSP_IS_CREDITS_MASK) >> BSP_IS_CREDITS_SHIFT;
}

static inline uint32_t bsp_inv_done(uint32_t status)
{
  return (status & BSP_IS_DONE_MASK) >> BSP_IS_DONE_SHIFT;
}

static inline uint32_t bsp_pf_vector(uint32_t inv_enable, uint32_t inv_vector, uint32_t fault_enable,
                                     uint32_t fault_vector)
{
  return (inv_enable ? BSP_PV_INV_ENABLE : 0u) | ((inv_vector << BSP_PV_INV_VECTOR_SHIFT) & BSP_PV_INV_VECTOR_MASK) |
         (fault_enable ? BSP_PV_FAULT_ENABLE : 0u) |
         ((fault_vector << BSP_PV_FAULT_VECTOR_SHIFT) & BSP_PV_FAULT_VECTOR_MASK);
}

/* Fault log fields */
static inline uint32_t bsp_fault_log_func(uint64_t entry)
{
  return (uint32_t)((entry & BSP_FL_FUNC_MASK) >> BSP_FL_FUNC_SHIFT);
}

static inline uint32_t bsp_fault_log_queue(uint64_t entry)
{
  return (uint32_t)((entry & BSP_FL_QUEUE_MASK) >> BSP_FL_QUEUE_SHIFT);
}

static inline uint32_t bsp_fault_log_kind(uint64_t entry)
{
  return (uint32_t)((entry & BSP_FL_KIND_MASK) >> BSP_FL_KIND_SHIFT);
}

static inline uint64_t bsp_fault_log_addr(uint64_t entry)
{
  return (entry & BSP_FL_ADDR_MASK) >> BSP_FL_ADDR_SHIFT;
}

/* Descriptor and record fields */
static inline uint32_t bsp_desc_ctrl(uint32_t dir, uint32_t irq, uint32_t fence)
{
  return ((dir << BSP_DC_DIR_SHIFT) & BSP_DC_DIR_MASK) | (irq ? BSP_DC_IRQ : 0u) | (fence ? BSP_DC_FENCE : 0u);
}

static inline uint32_t bsp_record_phase(const struct bsp_record *record)
{
  return record->flags & BSP_RF_PHASE;
}

/* Translation entries and walk addresses */
static inline uint64_t bsp_pte(uint64_t phys_addr, uint64_t flags)
{
  return (phys_addr & BSP_PTE_PPN_MASK) | flags;
}

static inline uint32_t bsp_level_index(uint64_t iova, uint32_t shift)
{
  return (uint32_t)(iova >> shift) & BSP_LEVEL_INDEX_MASK;
}

#ifdef __cplusplus
}
#endif

#endif
