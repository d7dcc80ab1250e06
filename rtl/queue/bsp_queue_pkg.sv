// Queue unit types

package bsp_queue_pkg;

  import bsp_pkg::*;

  // Widths
  localparam int unsigned BaseW = HostAddrW - 8;
  localparam int unsigned SlotCountW = $clog2(SlotMaxPerFunc + 1);
  localparam int unsigned FetchCountW = $clog2(FetchMaxPerFunc + 1);
  localparam int unsigned DescCountW = $clog2(FetchMaxDesc + 1);
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned LandRowW = FetchIdW + 2;
  localparam int unsigned RecordEntries = 16;
  localparam int unsigned RecordIdW = $clog2(RecordEntries);
  localparam int unsigned RecordMaxPerFunc = 2;
  localparam int unsigned SlotReserved = NumFunc * SlotMinPerFunc;
  localparam int unsigned SlotShared = NumSlot - SlotReserved;

  typedef logic [RingIndexW-1:0] ring_index_t;
  typedef logic [BaseW-1:0] ring_base_t;
  typedef logic [CtxW-1:0] ctx_t;

  // Queue state, one SRAM word per queue
  typedef struct packed {
    ring_base_t desc_base;
    ring_base_t cpl_base;
    logic [MsixVecW-1:0] vector;
    ring_index_t head;
    ring_index_t fetch;
    logic phase;
    logic [7:0] code;
    slot_t last_slot;
  } qstate_t;

  localparam qstate_t QstateReset = '{phase: 1'b1, default: '0};

  // Operations of the queue engine on the state SRAM
  typedef enum logic [1:0] {
    QOP_REG,
    QOP_FETCH,
    QOP_LINK,
    QOP_RET
  } qop_e;

  // Fetch issued by the queue engine
  typedef struct packed {
    func_t func;
    qid_t qid;
    ring_base_t base;
    ring_index_t index;
    logic [DescCountW-1:0] count;
  } fetch_op_t;

  // Group of slots appended to a queue after intake
  typedef struct packed {
    qid_t  qid;
    logic  has_slot;
    logic  stop;
    slot_t first;
    slot_t last;
  } link_op_t;

  // Operations from retirement
  typedef enum logic {
    RO_RETIRE = 1'b0,
    RO_POP = 1'b1
  } ret_kind_e;

  typedef struct packed {
    ret_kind_e kind;
    qid_t qid;
    slot_t slot;
    logic advance;
    logic halt;
    status_e code;
  } ret_op_t;

  // Queue state returned for a record
  typedef struct packed {
    ring_base_t cpl_base;
    ring_index_t head;
    logic phase;
    logic [MsixVecW-1:0] vector;
  } ret_rsp_t;

  // Descriptor written into a slot by intake
  typedef struct packed {
    slot_t slot;
    qid_t qid;
    ring_index_t index;
    dir_e dir;
    logic irq;
    logic fence;
    logic done;
    status_e status;
    logic [63:0] host_iova;
    dev_off_t dev_off;
    logic [DescLenW-1:0] length;
    logic [31:0] cookie;
  } slot_write_t;

  // Fields the hand-off reads back
  typedef struct packed {
    qid_t qid;
    logic [63:0] host_iova;
    dev_off_t dev_off;
    logic [DescLenW-1:0] length;
  } work_entry_t;

  // Fields retirement reads back
  typedef struct packed {
    qid_t qid;
    ring_index_t index;
    logic irq;
    logic [31:0] cookie;
  } retire_entry_t;

  // Quota change for one function
  typedef struct packed {
    func_t func;
    logic [DescCountW-1:0] count;
  } quota_event_t;

  function automatic func_t qid_func(qid_t queue_id);
    return func_t'(queue_id >> QueueW);
  endfunction

  // The function part of the queue number is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic queue_t qid_queue(qid_t queue_id);
    return queue_id[QueueW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // No 4-bit code exceeds the upper bound today. The check keeps the legal range in one place.
  /* verilator lint_off CMPCONST */
  function automatic logic size_legal(logic [3:0] log2);
    return 32'(log2) >= MinRingLog2 && 32'(log2) <= MaxRingLog2;
  endfunction
  /* verilator lint_on CMPCONST */

  function automatic ring_index_t ring_mask(logic [3:0] log2);
    return ring_index_t'((32'd1 << log2) - 32'd1);
  endfunction

endpackage
