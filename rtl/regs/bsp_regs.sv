// Register front end

`include "bsp_assert.svh"

module bsp_regs
  import bsp_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      init_done_i,

  // Host requests in
  input  logic                      cq_valid_i,
  output logic                      cq_ready_o,
  input  cq_beat_t                  cq_i,
  output logic                      cq_np_ok_o,

  // Completions out
  output logic                      cc_valid_o,
  input  logic                      cc_ready_i,
  output logic                      cc_sop_o,
  output logic                      cc_eop_o,
  output hdr_t                      cc_hdr_o,
  output func_t                     cc_func_o,
  output lanes_t                    cc_dw_en_o,
  output data_t                     cc_data_o,

  // Register bus
  output logic [NumRegUnit-1:0]     reg_valid_o,
  output reg_req_t                  reg_req_o,
  input  logic [NumRegUnit-1:0]     reg_ack_i,
  input  reg_rsp_t [NumRegUnit-1:0] reg_rsp_i,

  // Function state
  input  func_mask_t                func_enabled_i,
  input  func_mask_t                func_mse_i,
  input  func_mask_t                func_teardown_i,
  input  func_mask_t                func_teardown_start_i,
  output func_mask_t                func_busy_o,

  // Global status
  input  logic                      quota_overcommit_i,

  // Faults
  output logic                      fault_valid_o,
  output fault_t                    fault_o
);

  localparam int unsigned ReqDepth = 4;
  localparam int unsigned NpCountW = $clog2(NpCredits + 1);
  localparam int unsigned HeldW = $clog2(ReqDepth + 3);
  localparam logic [15:0] QueueRegEnd = 16'h0400;
  localparam logic [15:0] DoorbellEnd = 16'h1080;
  localparam logic [15:0] MsixTableEnd = 16'h2100;
  localparam logic [15:0] FuncRegEnd = 16'h4010;
  localparam logic [16:0] MgFuncEnd = 17'(MgFuncBase) + 17'(NumFunc * MgFuncStride);

  typedef enum logic [1:0] {
    ACT_UNIT,
    ACT_GLOBAL,
    ACT_BAD,
    ACT_EMPTY
  } action_e;

  typedef struct packed {
    logic [15:0] requester;
    logic [7:0]  tag;
    logic        t9;
    logic        t8;
    logic [2:0]  tc;
    logic        attr2;
    logic [1:0]  attr;
    logic [6:0]  lower_addr;
    logic [11:0] byte_count;
    logic        two_dw;
  } cpl_info_t;

  typedef struct packed {
    action_e     action;
    reg_unit_e   unit;
    logic        posted;
    reg_req_t    req;
    cpl_info_t   cpl;
    func_t       target;
    logic        counted;
    logic [15:0] offset;
  } mmio_t;

  typedef struct packed {
    func_t       func;
    logic        ur;
    cpl_info_t   cpl;
    logic [63:0] data;
  } cc_entry_t;

  // Byte position of the first enabled byte
  function automatic logic [1:0] first_offset(logic [3:0] be);
    casez (be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Disabled bytes after the last enabled byte
  function automatic logic [1:0] last_gap(logic [3:0] be);
    casez (be)
      4'b1???: return 2'd0;
      4'b01??: return 2'd1;
      4'b001?: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // Span of a one-dword request, a zero-length read counts one byte
  function automatic logic [2:0] single_bytes(logic [3:0] be);
    casez (be)
      4'b1??1: return 3'd4;
      4'b01?1: return 3'd3;
      4'b1?10: return 3'd3;
      4'b0011: return 3'd2;
      4'b0110: return 3'd2;
      4'b1100: return 3'd2;
      default: return 3'd1;
    endcase
  endfunction

  // Non-posted unless a memory write or a message
  function automatic logic is_posted(logic with_data, logic [4:0] kind);
    return (kind == TypeMem && with_data) || (kind[4:3] == 2'b10);
  endfunction

  // Capture

  logic       cq_take;
  logic       cq_take_sop;
  logic       skip_q;
  logic       cap_valid_q;
  hdr_t       cap_hdr_q;
  func_t      cap_func_q;
  logic [BarW-1:0] cap_bar_q;
  logic       cap_multi_q;
  logic [63:0] cap_qword_q;
  logic       cap_state_ok_q;
  logic       cap_counted_q;
  logic       cq_counted;
  logic       cq_state_ok;
  logic       req_in_ready;
  logic       req_push;
  host_addr_t cq_addr;
  tlp_dw0_t   cq_dw0;
  logic       cq_np_start;

  assign cq_addr = mem_hdr_addr(cq_i.hdr);
  assign cq_dw0 = tlp_dw0_t'(cq_i.hdr[31:0]);
  assign cq_np_start = cq_valid_i && cq_i.sop && !skip_q && !is_posted(cq_dw0.fmt[1], cq_dw0.kind);

  // Hold back a non-posted request that arrives without a reservation
  assign cq_ready_o = init_done_i
                      && (skip_q || ((!cap_valid_q || req_in_ready) && !(cq_np_start && !cq_np_ok_o)));
  assign cq_take = cq_valid_i && cq_ready_o;
  assign cq_take_sop = cq_take && cq_i.sop && !skip_q;

  // Judge the function state at acceptance. A request taken before a teardown starts is applied
  // even when it leaves the request queue later, and the teardown waits for it.
  assign cq_counted = !func_teardown_i[cq_i.func] && !func_teardown_start_i[cq_i.func];
  assign cq_state_ok = cq_counted && func_enabled_i[cq_i.func] && func_mse_i[cq_i.func];

  // Register the header beat and swallow the rest of a long TLP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
      cap_valid_q <= 1'b0;
    end else begin
      if (cq_take && skip_q && cq_i.eop) skip_q <= 1'b0;
      else if (cq_take_sop && !cq_i.eop) skip_q <= 1'b1;

      if (cq_take_sop) cap_valid_q <= 1'b1;
      else if (req_push) cap_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cq_take_sop) begin
      cap_hdr_q <= cq_i.hdr;
      cap_func_q <= cq_i.func;
      cap_bar_q <= cq_i.bar;
      cap_multi_q <= !cq_i.eop;
      cap_qword_q <= cq_i.data[64*cq_addr[5:3]+:64];
      cap_state_ok_q <= cq_state_ok;
      cap_counted_q <= cq_counted;
    end
  end

  // Decode

  mem_hdr_t   cap_hdr;
  host_addr_t cap_addr;
  logic [15:0] offset;
  logic [15:0] func_block;
  logic       is_mem;
  logic       shape_ok;
  logic       bar_ok;
  logic       mapped;
  logic       global_reg;
  reg_unit_e  unit;
  logic [12:0] span;
  logic [1:0] head_gap;
  logic [1:0] tail_gap;
  mmio_t      decoded;
  logic       unused_decode_bits;

  assign cap_hdr = mem_hdr_t'(cap_hdr_q);
  assign cap_addr = mem_hdr_addr(cap_hdr_q);
  assign offset = {cap_addr[15:3], 3'b000};
  assign func_block = offset - MgFuncBase;

  // Check the request shape, BAR and function
  always_comb begin
    is_mem = (cap_hdr.dw0.kind == TypeMem) && !cap_hdr.dw0.fmt[2];
    shape_ok = is_mem && !cap_multi_q && !cap_hdr.dw0.ep
               && (((cap_hdr.dw0.length == 10'd1) && (cap_hdr.last_be == 4'h0))
                   || ((cap_hdr.dw0.length == 10'd2) && !cap_addr[2]
                       && (cap_hdr.last_be != 4'h0)));
    bar_ok = (cap_bar_q == BarFunc) || ((cap_bar_q == BarMgmt) && (cap_func_q == '0));
  end

  // Look up the owning unit
  always_comb begin
    mapped = 1'b1;
    global_reg = 1'b0;
    unit = RU_REGS;
    if (cap_bar_q == BarFunc) begin
      if (offset < QueueRegEnd) unit = RU_QUEUE;
      else if (offset >= FnDoorbellBase && offset < DoorbellEnd) unit = RU_QUEUE;
      else if (offset >= FnMsixTable && offset < MsixTableEnd) unit = RU_MSIX;
      else if (offset == FnMsixPba) unit = RU_MSIX;
      else if (offset >= FnFault && offset < FuncRegEnd) unit = RU_FUNC;
      else mapped = 1'b0;
    end else begin
      if (offset == MgId) global_reg = 1'b1;
      else if (offset == MgCplTimeout) unit = RU_CPL;
      else if (offset == MgInvAddr || offset == MgInvCmd) unit = RU_XLAT;
      else if (offset == MgFaultLog || offset == MgFaultOverflow) unit = RU_FUNC;
      else if (offset == MgPfVector) unit = RU_MSIX;
      else if (offset >= MgFuncBase && 17'(offset) < MgFuncEnd) begin
        case (func_block[5:4])
          2'd0: unit = RU_SCHED;
          2'd1: unit = RU_FUNC;
          2'd2: unit = RU_XLAT;
          default: begin
            unit = RU_FUNC;
            mapped = (func_block[3] == 1'b0);
          end
        endcase
      end else mapped = 1'b0;
    end
  end

  // Byte count of the requested bytes
  assign head_gap = first_offset(cap_hdr.first_be);
  assign tail_gap = last_gap(cap_hdr.last_be);

  always_comb begin
    if (!is_mem) span = 13'd4;
    else if (cap_hdr.dw0.length == 10'd1) span = 13'(single_bytes(cap_hdr.first_be));
    else
      span = {(cap_hdr.dw0.length == 10'd0), cap_hdr.dw0.length, 2'b00} - 13'(head_gap)
             - 13'(tail_gap);
  end

  assign unused_decode_bits = ^{cq_dw0[23:0], cq_addr[63:6], cq_addr[2:0], cap_hdr.addr_lo, cap_hdr.ph,
                                cap_hdr.addr_hi, cap_addr[63:16], func_block[15:6], func_block[2:0],
                                span[12]};

  // Build the queued request
  always_comb begin
    decoded = '0;
    decoded.posted = is_posted(cap_hdr.dw0.fmt[1], cap_hdr.dw0.kind);
    decoded.unit = unit;
    decoded.target = cap_func_q;
    decoded.counted = cap_counted_q;
    decoded.offset = cap_addr[15:0];
    decoded.cpl.requester = cap_hdr.requester;
    decoded.cpl.tag = cap_hdr.tag;
    decoded.cpl.t9 = cap_hdr.dw0.t9;
    decoded.cpl.t8 = cap_hdr.dw0.t8;
    decoded.cpl.tc = cap_hdr.dw0.tc;
    decoded.cpl.attr2 = cap_hdr.dw0.attr2;
    decoded.cpl.attr = cap_hdr.dw0.attr;
    decoded.cpl.lower_addr = is_mem ? {cap_addr[6:2], first_offset(cap_hdr.first_be)} : 7'd0;
    decoded.cpl.byte_count = span[11:0];
    decoded.cpl.two_dw = (cap_hdr.dw0.length == 10'd2);
    decoded.req.func = (cap_bar_q == BarMgmt) ? '0 : cap_func_q;
    decoded.req.mgmt = (cap_bar_q == BarMgmt);
    decoded.req.addr = offset;
    decoded.req.write = cap_hdr.dw0.fmt[1];
    decoded.req.wdata = cap_qword_q;
    if (cap_hdr.dw0.fmt[1]) begin
      decoded.req.wstrb = cap_addr[2] ? {cap_hdr.first_be, 4'h0}
                                      : {cap_hdr.last_be, cap_hdr.first_be};
    end

    if (!shape_ok || !bar_ok || !cap_state_ok_q || !mapped) decoded.action = ACT_BAD;
    else if (cap_hdr.dw0.length == 10'd1 && cap_hdr.first_be == 4'h0) decoded.action = ACT_EMPTY;
    else if (global_reg) decoded.action = ACT_GLOBAL;
    else decoded.action = ACT_UNIT;
  end

  // Request queue

  logic  req_out_valid;
  logic [$clog2(ReqDepth+1)-1:0] unused_req_count;
  logic  req_pop;
  mmio_t req_head;

  assign req_push = cap_valid_q && req_in_ready;

  bsp_fifo #(
    .Width($bits(mmio_t)),
    .Depth(ReqDepth)
  ) u_req_fifo (
    .clk_i,
    .rst_ni,
    .clear_i    (1'b0),
    .in_valid_i (cap_valid_q),
    .in_ready_o (req_in_ready),
    .in_data_i  (decoded),
    .out_valid_o(req_out_valid),
    .out_ready_i(req_pop),
    .out_data_o (req_head),
    .count_o    (unused_req_count)
  );

  // Apply in arrival order

  logic      cur_valid_q;
  mmio_t     cur_q;
  logic      cur_ack;
  reg_rsp_t  cur_rsp;
  logic      cur_done;
  logic      cc_in_ready;
  logic      cc_push;
  cc_entry_t cc_in;

  always_comb begin
    cur_ack = 1'b0;
    cur_rsp = '0;
    for (int u = 0; u < NumRegUnit; u++) begin
      if (cur_q.unit == reg_unit_e'(u)) begin
        cur_ack = reg_ack_i[u];
        cur_rsp = reg_rsp_i[u];
      end
    end

    unique case (cur_q.action)
      ACT_UNIT: cur_done = cur_valid_q && cur_ack && (cur_q.posted || cc_in_ready);
      default: cur_done = cur_valid_q && (cur_q.posted || cc_in_ready);
    endcase
  end

  assign req_pop = req_out_valid && (!cur_valid_q || cur_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (req_pop) begin
      cur_valid_q <= 1'b1;
    end else if (cur_done) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_pop) cur_q <= req_head;
  end

  // Drive the register bus. Valid stays high when the next request follows an ack at once,
  // so a unit must treat each ack as the end of exactly one access.
  always_comb begin
    reg_valid_o = '0;
    if (cur_valid_q && cur_q.action == ACT_UNIT) reg_valid_o[cur_q.unit] = 1'b1;
  end

  assign reg_req_o = cur_q.req;

  // Queue the completion of a non-posted request
  always_comb begin
    cc_in = '0;
    cc_in.func = cur_q.target;
    cc_in.cpl = cur_q.cpl;
    unique case (cur_q.action)
      ACT_UNIT: begin
        cc_in.ur = cur_rsp.err;
        cc_in.data = cur_rsp.rdata;
      end
      ACT_GLOBAL: begin
        cc_in.ur = 1'b0;
        cc_in.data = {31'b0, quota_overcommit_i, BlockId};
      end
      ACT_EMPTY: cc_in.ur = 1'b0;
      default: cc_in.ur = 1'b1;
    endcase
  end

  assign cc_push = cur_done && !cur_q.posted;

  // Name the queue only for its own registers
  logic queue_reg;

  assign queue_reg = (cur_q.unit == RU_QUEUE) && (cur_q.offset < QueueRegEnd)
                     && !cur_q.offset[5] && (cur_q.offset[15:6] < 10'(QueuesPerFunc));

  // Log posted requests that were refused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o <= 1'b0;
      fault_o <= '0;
    end else begin
      fault_valid_o <= cur_done && cur_q.posted
                       && (cur_q.action == ACT_BAD || (cur_q.action == ACT_UNIT && cur_rsp.err));
      if (cur_done) begin
        fault_o.func <= cur_q.target;
        fault_o.qnum <= '0;
        if (queue_reg) begin
          fault_o.qnum <= queue_t'(cur_q.offset >> $clog2(FnQueueStride));
        end
        fault_o.kind <= FK_MMIO;
        fault_o.addr <= HostAddrW'(cur_q.offset);
      end
    end
  end

  // Requests held per function

  logic [HeldW-1:0] held_q [NumFunc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NumFunc; f++) held_q[f] <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        held_q[f] <= held_q[f] + HeldW'(cq_take_sop && cq_counted && (cq_i.func == func_t'(f)))
                     - HeldW'(cur_done && cur_q.counted && (cur_q.target == func_t'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) func_busy_o[f] = (held_q[f] != '0);
  end

  // Completions

  logic      cc_out_valid;
  logic [$clog2(NpCredits+1)-1:0] unused_cc_count;
  cc_entry_t cc_head;
  cpl_hdr_t  cpl;
  logic [3:0] first_lane;

  bsp_fifo #(
    .Width($bits(cc_entry_t)),
    .Depth(NpCredits)
  ) u_cc_fifo (
    .clk_i,
    .rst_ni,
    .clear_i    (1'b0),
    .in_valid_i (cc_push),
    .in_ready_o (cc_in_ready),
    .in_data_i  (cc_in),
    .out_valid_o(cc_out_valid),
    .out_ready_i(cc_ready_i && init_done_i),
    .out_data_o (cc_head),
    .count_o    (unused_cc_count)
  );

  // Format the completion header
  always_comb begin
    cpl = '0;
    cpl.dw0.fmt = cc_head.ur ? FmtNoData3 : FmtData3;
    cpl.dw0.kind = TypeCpl;
    cpl.dw0.t9 = cc_head.cpl.t9;
    cpl.dw0.t8 = cc_head.cpl.t8;
    cpl.dw0.tc = cc_head.cpl.tc;
    cpl.dw0.attr2 = cc_head.cpl.attr2;
    cpl.dw0.attr = cc_head.cpl.attr;
    cpl.dw0.length = cc_head.ur ? 10'd0 : (cc_head.cpl.two_dw ? 10'd2 : 10'd1);
    cpl.status = cc_head.ur ? CPL_UR : CPL_SC;
    cpl.byte_count = cc_head.cpl.byte_count;
    cpl.requester = cc_head.cpl.requester;
    cpl.tag = cc_head.cpl.tag;
    cpl.lower_addr = cc_head.cpl.lower_addr;
  end

  assign first_lane = cc_head.cpl.lower_addr[5:2];
  assign cc_valid_o = cc_out_valid && init_done_i;
  assign cc_sop_o = 1'b1;
  assign cc_eop_o = 1'b1;
  assign cc_hdr_o = hdr_t'(cpl);
  assign cc_func_o = cc_head.func;
  assign cc_data_o = {(DataW / 64) {cc_head.data}};

  always_comb begin
    cc_dw_en_o = '0;
    if (!cc_head.ur) begin
      cc_dw_en_o[first_lane] = 1'b1;
      if (cc_head.cpl.two_dw) cc_dw_en_o[first_lane+1] = 1'b1;
    end
  end

  // Non-posted credits

  logic [NpCountW-1:0] np_count_q;
  logic                np_take;
  logic                cc_take;

  assign np_take = cq_take && cq_np_start;
  assign cc_take = cc_valid_o && cc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) np_count_q <= '0;
    else np_count_q <= np_count_q + NpCountW'(np_take) - NpCountW'(cc_take);
  end

  // Leave the credit indication free of init_done_i, so a read waiting since reset is taken in
  // the first ready cycle
  assign cq_np_ok_o = (np_count_q < NpCountW'(NpCredits));

  // Checks

`ifndef SYNTHESIS
  logic bus_waiting;
  assign bus_waiting = |(reg_valid_o & ~reg_ack_i);

  `BSP_ASSERT_STABLE(RegsCqStable, cq_valid_i, cq_ready_o, cq_i)
  `BSP_ASSERT(RegsNpOnlyWithCredit, np_take |-> cq_np_ok_o)
  `BSP_ASSERT(RegsNpCountBound, np_count_q <= NpCountW'(NpCredits))
  `BSP_ASSERT(RegsNpCountNoUnderflow, cc_take |-> np_count_q != '0)
  `BSP_ASSERT(RegsCcNeverFull, cc_push |-> cc_in_ready)
  `BSP_ASSERT(RegsNoTransferBeforeInit, !init_done_i |-> !cq_ready_o && !cc_valid_o)
  `BSP_ASSERT(RegsBusOneHot, $onehot0(reg_valid_o))
  `BSP_ASSERT(RegsBusHold, bus_waiting |=> $stable(reg_valid_o) && $stable(reg_req_o))
  `BSP_ASSERT(RegsAckWithValid, (reg_ack_i & ~reg_valid_o) == '0)
  `BSP_ASSERT(RegsOneInFlight, cur_valid_q && !cur_done |-> !req_pop)
  `BSP_ASSERT(RegsHeldNoUnderflow, cur_done && cur_q.counted |-> func_busy_o[cur_q.target])
  `BSP_ASSERT(RegsHeldBound, cq_take_sop |-> held_q[cq_i.func] <= HeldW'(ReqDepth + 1))
  `BSP_ASSERT_STABLE(RegsCcStable, cc_valid_o, cc_ready_i, {cc_hdr_o, cc_func_o, cc_dw_en_o})
  `BSP_ASSERT_KNOWN(RegsCqReadyKnown, cq_ready_o)
  `BSP_ASSERT_KNOWN(RegsBusValidKnown, reg_valid_o)
  `BSP_COVER(RegsCoverNpFull, !cq_np_ok_o && init_done_i)
  `BSP_COVER(RegsCoverNpHeld, cq_np_start && !cq_np_ok_o)
`endif

endmodule
