// Per-queue flags

`include "bsp_assert.svh"

module bsp_queue_flags
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Function state
    input func_mask_t func_bme_i,
    input func_mask_t func_scrub_i,
    input func_mask_t func_release_i,

    // Doorbells
    input logic bell_apply_i,
    input qid_t bell_qid_i,

    // Operation in stage B
    input logic       op_valid_i,
    input qop_e       op_i,
    input qid_t       op_qid_i,
    input logic       op_write_i,
    input logic       ctrl_write_i,
    input logic       ctrl_enable_i,
    input logic [3:0] ctrl_log2_i,
    input logic       ctrl_restart_i,
    input logic       restart_apply_i,
    input logic       enable_rise_i,
    input logic       size_fault_i,
    input logic       fetch_started_i,
    input logic       fetch_all_i,
    input logic       link_has_slot_i,
    input logic       link_stop_i,
    input logic       halt_fault_i,
    input logic       clear_nonempty_i,

    // Flags
    output logic [NumQueue-1:0]      valid_o,
    output logic [NumQueue-1:0]      tail_valid_o,
    output logic [NumQueue-1:0]      enable_o,
    output logic [NumQueue-1:0]      halted_o,
    output logic [NumQueue-1:0]      stopped_o,
    output logic [NumQueue-1:0]      pending_o,
    output logic [NumQueue-1:0]      fetching_o,
    output logic [NumQueue-1:0]      nonempty_o,
    output logic [NumQueue-1:0]      restart_o,
    output logic [NumQueue-1:0]      bme_halt_o,
    output logic [NumQueue-1:0][3:0] log2_o,

    // Halt faults of a bus-master clear
    output logic bme_emit_o,
    output qid_t bme_qid_o
);

  typedef struct packed {
    logic valid;
    logic tail_valid;
    logic enable;
    logic halted;
    logic stopped;
    logic pending;
    logic fetching;
    logic nonempty;
    logic restart;
    logic bme_halt;
    logic bme_fault;
    logic [3:0] log2;
  } queue_flags_t;

  localparam queue_flags_t FlagsReset = '{log2: 4'(MinRingLog2), default: '0};

  logic [NumQueue-1:0] valid_q, tail_valid_q, enable_q, halted_q, stopped_q;
  logic [NumQueue-1:0] pending_q, fetching_q, nonempty_q, restart_q, bme_halt_q, bme_fault_q;
  logic [NumQueue-1:0][3:0] log2_q;
  logic bell_q;
  qid_t bell_qid_q;

  // Bus-master halt scan
  func_mask_t bme_q, bme_fall;
  logic [FuncW-1:0] bme_scan_q;
  logic [QueuesPerFunc-1:0] bme_scan_bits;
  logic bme_hit;
  logic [QueueW-1:0] bme_index;

  // Watch bus mastering fall
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bme_q <= '0;
    else bme_q <= func_bme_i;
  end

  assign bme_fall = bme_q & ~func_bme_i;

  // Raise one halt fault per queue stopped by a bus-master clear, scanning one function a cycle
  always_comb begin
    bme_scan_bits = bme_fault_q[bme_scan_q*QueuesPerFunc+:QueuesPerFunc];
    bme_hit = |bme_scan_bits;
    bme_index = '0;
    for (int q = QueuesPerFunc - 1; q >= 0; q--) begin
      if (bme_scan_bits[q]) bme_index = QueueW'(q);
    end
    bme_qid_o  = qid(func_t'(bme_scan_q), bme_index);
    bme_emit_o = bme_hit && !halt_fault_i && !size_fault_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bme_scan_q <= '0;
    else if (!bme_hit) bme_scan_q <= bme_scan_q + 1'b1;
  end

  // Remember last cycle's doorbell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bell_q <= 1'b0;
      bell_qid_q <= '0;
    end else begin
      bell_q <= bell_apply_i;
      bell_qid_q <= bell_qid_i;
    end
  end

  // Queue decoders
  localparam int unsigned LowW = QidW / 2;
  localparam int unsigned HighW = QidW - LowW;

  // Decode in two halves, so every queue takes one AND of two predecoded lines
  function automatic logic [NumQueue-1:0] decode(qid_t queue_id);
    logic [2**LowW-1:0] low;
    logic [2**HighW-1:0] high;
    for (int i = 0; i < 2 ** LowW; i++) low[i] = (queue_id[LowW-1:0] == LowW'(i));
    for (int j = 0; j < 2 ** HighW; j++) high[j] = (queue_id[QidW-1:LowW] == HighW'(j));
    for (int q = 0; q < NumQueue; q++) decode[q] = high[q/(2**LowW)] && low[q%(2**LowW)];
  endfunction

  logic [NumQueue-1:0] bell_hit, op_hit, emit_hit;
  logic op_reg, op_fetch, op_link, op_ret;
  logic reg_rise, fetch_clear;

  assign bell_hit = decode(bell_qid_i);
  assign op_hit = decode(op_qid_i);
  assign emit_hit = decode(bme_qid_o);

  // Qualify the operation once for every queue
  always_comb begin
    op_reg = op_valid_i && op_i == QOP_REG && ctrl_write_i;
    op_fetch = op_valid_i && op_i == QOP_FETCH;
    op_link = op_valid_i && op_i == QOP_LINK;
    op_ret = op_valid_i && op_i == QOP_RET;
    reg_rise = op_reg && enable_rise_i;
    fetch_clear = op_fetch && fetch_all_i && !(bell_q && bell_qid_q == op_qid_i)
                  && !(bell_apply_i && bell_qid_i == op_qid_i);
  end

  // Update the flags of every queue, later rules win
  for (genvar q = 0; q < NumQueue; q++) begin : g_queue
    localparam int unsigned Func = q / QueuesPerFunc;

    queue_flags_t flags_q, flags_d;

    always_comb begin
      flags_d = flags_q;

      // Doorbell and state write
      if (bell_apply_i && bell_hit[q]) begin
        flags_d.tail_valid = 1'b1;
        flags_d.pending = 1'b1;
      end
      if (op_write_i && op_hit[q]) flags_d.valid = 1'b1;

      // Control register write, both rings start over on a rising enable
      if (op_reg && op_hit[q]) begin
        flags_d.enable = ctrl_enable_i;
        flags_d.log2 = ctrl_log2_i;
        if (ctrl_restart_i && flags_q.halted) flags_d.restart = 1'b1;
        if (reg_rise) begin
          flags_d.tail_valid = 1'b0;
          flags_d.pending = 1'b0;
          flags_d.halted = size_fault_i;
          flags_d.stopped = 1'b0;
          flags_d.restart = 1'b0;
          flags_d.bme_halt = 1'b0;
          flags_d.bme_fault = 1'b0;
        end
      end

      // Fetch, link and return
      if (op_fetch && op_hit[q]) begin
        if (fetch_started_i) flags_d.fetching = 1'b1;
        if (fetch_clear) flags_d.pending = 1'b0;
      end
      if (op_link && op_hit[q]) begin
        flags_d.fetching = 1'b0;
        if (link_has_slot_i) flags_d.nonempty = 1'b1;
        if (link_stop_i) flags_d.stopped = 1'b1;
      end
      if (op_ret && op_hit[q]) begin
        if (halt_fault_i) flags_d.halted = 1'b1;
        if (clear_nonempty_i) flags_d.nonempty = 1'b0;
      end

      // Restart at the write, or at the operation that leaves the queue idle
      if (restart_apply_i && op_hit[q]) begin
        flags_d.halted = 1'b0;
        flags_d.stopped = 1'b0;
        flags_d.restart = 1'b0;
        flags_d.bme_halt = 1'b0;
        flags_d.pending = 1'b1;
      end

      // Halt the queue if it runs when its function loses bus mastering, judged after this
      // cycle's operation so that a restart or enable applied now counts. A halted queue keeps its
      // ERROR, and a restart still waiting for BUSY is cancelled.
      if (bme_fall[Func] && flags_d.enable && !flags_d.halted) begin
        flags_d.halted = 1'b1;
        flags_d.bme_halt = 1'b1;
        flags_d.bme_fault = 1'b1;
      end
      if (bme_fall[Func]) flags_d.restart = 1'b0;
      if (bme_emit_o && emit_hit[q]) flags_d.bme_fault = 1'b0;

      // Empty the slot list when the function's slots are released
      if (func_release_i[Func]) begin
        flags_d.nonempty = 1'b0;
        flags_d.restart = 1'b0;
      end

      // Clear the queue when its function is scrubbed
      if (func_scrub_i[Func]) flags_d = FlagsReset;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) flags_q <= FlagsReset;
      else flags_q <= flags_d;
    end

    assign valid_q[q] = flags_q.valid;
    assign tail_valid_q[q] = flags_q.tail_valid;
    assign enable_q[q] = flags_q.enable;
    assign halted_q[q] = flags_q.halted;
    assign stopped_q[q] = flags_q.stopped;
    assign pending_q[q] = flags_q.pending;
    assign fetching_q[q] = flags_q.fetching;
    assign nonempty_q[q] = flags_q.nonempty;
    assign restart_q[q] = flags_q.restart;
    assign bme_halt_q[q] = flags_q.bme_halt;
    assign bme_fault_q[q] = flags_q.bme_fault;
    assign log2_q[q] = flags_q.log2;
  end

  assign valid_o = valid_q;
  assign tail_valid_o = tail_valid_q;
  assign enable_o = enable_q;
  assign halted_o = halted_q;
  assign stopped_o = stopped_q;
  assign pending_o = pending_q;
  assign fetching_o = fetching_q;
  assign nonempty_o = nonempty_q;
  assign restart_o = restart_q;
  assign bme_halt_o = bme_halt_q;
  assign log2_o = log2_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(FlagsFetchOnlyWhenIdle,
              op_valid_i && op_i == QOP_FETCH && fetch_started_i |-> !fetching_q[op_qid_i])
  `BSP_ASSERT(FlagsRestartOnHalted, restart_apply_i |-> halted_q[op_qid_i])

  for (genvar f = 0; f < NumFunc; f++) begin : g_assert
    `BSP_ASSERT(FlagsBmeCancelsRestart,
                bme_fall[f] |=> restart_q[f*QueuesPerFunc+:QueuesPerFunc] == '0)
  end

  `BSP_ASSERT(FlagsRestartWaitsForBusy,
              (restart_q & ~(halted_q & (nonempty_q | fetching_q))) == '0)
  `BSP_ASSERT(FlagsGateDropHalted, (bme_halt_q & ~halted_q) == '0)
`endif

endmodule
