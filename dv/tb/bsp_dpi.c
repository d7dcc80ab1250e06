/* Register map glue for the testbench */

#include <stdint.h>

#include "bsp_regs.h"

/* Verilator builds this file as C++, so keep C linkage for the imports */
#ifdef __cplusplus
extern "C" {
#endif

/* Queue register selectors, in the order the tests use */
enum { Q_DESC_BASE, Q_CPL_BASE, Q_CTRL, Q_STATUS, Q_HEAD, Q_TAIL };

static const uint32_t queue_regs[] = {BSP_QR_DESC_BASE, BSP_QR_CPL_BASE, BSP_QR_CTRL,
                                      BSP_QR_STATUS,    BSP_QR_HEAD,     BSP_QR_TAIL};

/* Management BAR words */
enum { MG_ID, MG_STATUS, MG_CPL_TIMEOUT, MG_INV_ADDR, MG_INV_CMD, MG_INV_STATUS,
       MG_FAULT_LOG, MG_FAULT_OVERFLOW, MG_PF_VECTOR };

static const uint32_t mgmt_regs[] = {BSP_MG_ID,         BSP_MG_STATUS,     BSP_MG_CPL_TIMEOUT,
                                     BSP_MG_INV_ADDR,   BSP_MG_INV_CMD,    BSP_MG_INV_STATUS,
                                     BSP_MG_FAULT_LOG,  BSP_MG_FAULT_OVERFLOW, BSP_MG_PF_VECTOR};

/* Per-function block of the management BAR */
enum { MF_WEIGHT, MF_TAG_QUOTA, MF_LINE_QUOTA, MF_APER_BASE, MF_APER_SIZE, MF_XLAT_ROOT,
       MF_XLAT_CTRL, MF_FAULT };

static const uint32_t func_regs[] = {BSP_MF_WEIGHT,    BSP_MF_TAG_QUOTA, BSP_MF_LINE_QUOTA,
                                     BSP_MF_APER_BASE, BSP_MF_APER_SIZE, BSP_MF_XLAT_ROOT,
                                     BSP_MF_XLAT_CTRL, BSP_MF_FAULT};

/* MSI-X entry fields */
static const uint32_t msix_fields[] = {BSP_MSIX_ADDR_LO, BSP_MSIX_ADDR_HI, BSP_MSIX_DATA,
                                       BSP_MSIX_VECTOR_CTRL};

unsigned bsp_dpi_bar(int mgmt) {
  return mgmt ? BSP_BAR_MGMT : BSP_BAR_FUNC;
}

unsigned bsp_dpi_block_id(void) {
  return BSP_BLOCK_ID;
}

unsigned bsp_dpi_queue_reg(int queue_index, int which) {
  return bsp_queue_reg((uint32_t)queue_index, queue_regs[which % 6]);
}

unsigned bsp_dpi_doorbell(int queue_index) {
  return bsp_doorbell((uint32_t)queue_index);
}

unsigned bsp_dpi_msix_reg(int vector, int field) {
  return bsp_msix_reg((uint32_t)vector, msix_fields[field % 4]);
}

unsigned bsp_dpi_msix_pba(void) {
  return BSP_FN_MSIX_PBA;
}

unsigned bsp_dpi_fn_reg(int info) {
  return info ? BSP_FN_INFO : BSP_FN_FAULT;
}

unsigned bsp_dpi_mg_reg(int which) {
  return mgmt_regs[which % 9];
}

unsigned bsp_dpi_mg_func(int func, int which) {
  return bsp_mgmt_func_reg((uint32_t)func, func_regs[which % 8]);
}

/* Field packers */
unsigned bsp_dpi_queue_ctrl(int enable, int log2_size, int vector) {
  return bsp_queue_ctrl((uint32_t)enable, (uint32_t)log2_size, (uint32_t)vector);
}

unsigned bsp_dpi_queue_restart(void) {
  return BSP_QC_RESTART;
}

unsigned bsp_dpi_queue_halted(unsigned status) {
  return (status & BSP_QS_HALTED) != 0;
}

unsigned bsp_dpi_queue_busy(unsigned status) {
  return (status & BSP_QS_BUSY) != 0;
}

unsigned bsp_dpi_queue_error(unsigned status) {
  return bsp_queue_error(status);
}

unsigned bsp_dpi_xlat_ctrl(int bypass) {
  return bsp_xlat_ctrl((uint32_t)bypass, 0u, 0u, 0u);
}

unsigned bsp_dpi_tag_quota(int minimum, int maximum) {
  return bsp_tag_quota((uint32_t)minimum, (uint32_t)maximum);
}

unsigned bsp_dpi_line_quota(int minimum, int maximum) {
  return bsp_line_quota((uint32_t)minimum, (uint32_t)maximum);
}

unsigned bsp_dpi_inv_cmd(int scope, int func, int pages) {
  return bsp_inv_cmd((uint32_t)scope, (uint32_t)func, (uint32_t)pages);
}

unsigned bsp_dpi_fault_bit(int kind) {
  return BSP_FAULT_BIT((unsigned)kind);
}

/* Fault log entry fields */
unsigned bsp_dpi_log_valid(uint64_t entry) {
  return (entry & BSP_FL_VALID) != 0;
}

unsigned bsp_dpi_log_func(uint64_t entry) {
  return bsp_fault_log_func(entry);
}

unsigned bsp_dpi_log_queue(uint64_t entry) {
  return bsp_fault_log_queue(entry);
}

unsigned bsp_dpi_log_kind(uint64_t entry) {
  return bsp_fault_log_kind(entry);
}

uint64_t bsp_dpi_log_addr(uint64_t entry) {
  return bsp_fault_log_addr(entry);
}

/* Descriptor control word and table entry */
unsigned bsp_dpi_desc_ctrl(int dir, int irq, int fence) {
  return bsp_desc_ctrl((uint32_t)dir, (uint32_t)irq, (uint32_t)fence);
}

uint64_t bsp_dpi_pte(uint64_t phys_addr, int read, int write, int leaf) {
  return bsp_pte(phys_addr, BSP_PTE_VALID | (read ? BSP_PTE_READ : 0u) |
                                (write ? BSP_PTE_WRITE : 0u) | (leaf ? BSP_PTE_LEAF : 0u));
}

#ifdef __cplusplus
}
#endif
