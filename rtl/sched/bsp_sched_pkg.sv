// Scheduler types

package bsp_sched_pkg;

  import bsp_pkg::*;

  localparam int unsigned DeficitW = 18;
  localparam int unsigned ReqCountW = 16;
  localparam int unsigned ReqLinesW = 4;
  localparam int unsigned TagQuotaW = 8;
  localparam int unsigned LineQuotaW = 11;
  localparam int unsigned ChargeW = 13;
  localparam int unsigned CtxOffsetW = DescLenW;
  localparam int unsigned CtxNumStage = 3;

  // Deficit of an idle function and the cap above one quantum
  localparam int signed RestDeficit = MaxReqBytes;

  // A function that has work but no request ready banks up to 2 ** BankShift quanta above rest
  localparam int unsigned BankShift = 2;

  // A signed element type, because elements of a signed packed array are unsigned
  typedef logic signed [DeficitW-1:0] deficit_t;

  // Context passes
  typedef enum logic [1:0] {
    OP_ISSUE = 2'd0,
    OP_PREP = 2'd1,
    OP_DISCARD = 2'd2,
    OP_FAULT = 2'd3
  } ctx_op_e;

  // Descriptor as held by a context
  typedef struct packed {
    queue_t qnum;
    slot_t slot;
    host_addr_t host_iova;
    dev_off_t dev_off;
    logic [DescLenW-1:0] length;
  } ctx_desc_t;

  // Request leaving a context. A marker ends a read descriptor without sending anything.
  typedef struct packed {
    logic void_req;
    logic marker;
    logic last;
    func_t func;
    queue_t qnum;
    slot_t slot;
    logic [ReqCountW-1:0] count;
    status_e status;
    logic epoch;
    func_t xfunc;
    logic perm_ok;
    host_addr_t host_addr;
    dev_off_t dev_off;
    req_len_t len;
    logic [ReqLinesW-1:0] lines;
    hdr_t hdr;
  } sched_req_t;

  // Payload owner queued behind each accepted header
  typedef enum logic [1:0] {
    PAY_RECORD = 2'd0,
    PAY_MSIX   = 2'd1,
    PAY_WRITE  = 2'd2
  } pay_src_e;

  typedef struct packed {
    pay_src_e src;
    logic [BeatCountW-1:0] beats;
  } pay_entry_t;

endpackage
