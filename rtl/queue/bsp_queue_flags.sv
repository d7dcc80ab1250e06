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
    output qid_t bme_qid_o,

    // Restarts that can run
    output logic restart_valid_o,
    output qid_t restart_qid_o,
    input  logic restart_grant_i
);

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

  // Restart scan
  logic [FuncW-1:0] scan_func_q;
  logic restart_valid_q;
  qid_t restart_qid_q;
  logic [QueuesPerFunc-1:0] scan_ready;
  logic scan_hit;
  logic [QueueW-1:0] scan_index;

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

  // Scan one function per cycle for restarts that can run
  always_comb begin
    scan_ready = '0;
    for (int q = 0; q < QueuesPerFunc; q++) begin
      scan_ready[q] = restart_q[qid(func_t'(scan_func_q), queue_t'(q))] &&
          !nonempty_q[qid(func_t'(scan_func_q), queue_t'(q))] &&
          !fetching_q[qid(func_t'(scan_func_q), queue_t'(q))];
    end
    scan_hit   = |scan_ready;
    scan_index = '0;
    for (int q = QueuesPerFunc - 1; q >= 0; q--) begin
      if (scan_ready[q]) scan_index = QueueW'(q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_func_q <= '0;
      restart_valid_q <= 1'b0;
      restart_qid_q <= '0;
    end else if (restart_valid_q) begin
      if (restart_grant_i) restart_valid_q <= 1'b0;
    end else begin
      restart_valid_q <= scan_hit;
      restart_qid_q <= qid(func_t'(scan_func_q), queue_t'(scan_index));
      scan_func_q <= scan_func_q + 1'b1;
    end
  end

  assign restart_valid_o = restart_valid_q;
  assign restart_qid_o   = restart_qid_q;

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

  // Update the flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tail_valid_q <= '0;
      enable_q <= '0;
      halted_q <= '0;
      stopped_q <= '0;
      pending_q <= '0;
      fetching_q <= '0;
      nonempty_q <= '0;
      restart_q <= '0;
      bme_halt_q <= '0;
      bme_fault_q <= '0;
      log2_q <= {NumQueue{4'(MinRingLog2)}};
    end else begin
      if (bell_apply_i) begin
        tail_valid_q[bell_qid_i] <= 1'b1;
        pending_q[bell_qid_i] <= 1'b1;
      end

      if (op_write_i) valid_q[op_qid_i] <= 1'b1;

      if (op_valid_i) begin
        unique case (op_i)
          QOP_REG: begin
            if (ctrl_write_i) begin
              enable_q[op_qid_i] <= ctrl_enable_i;
              log2_q[op_qid_i]   <= ctrl_log2_i;
              if (ctrl_restart_i && halted_q[op_qid_i]) restart_q[op_qid_i] <= 1'b1;

              // Start both rings over on a rising enable
              if (enable_rise_i) begin
                tail_valid_q[op_qid_i] <= 1'b0;
                pending_q[op_qid_i] <= 1'b0;
                halted_q[op_qid_i] <= size_fault_i;
                stopped_q[op_qid_i] <= 1'b0;
                restart_q[op_qid_i] <= 1'b0;
                bme_halt_q[op_qid_i] <= 1'b0;
                bme_fault_q[op_qid_i] <= 1'b0;
              end
            end
          end
          QOP_FETCH: begin
            if (fetch_started_i) fetching_q[op_qid_i] <= 1'b1;
            if (fetch_all_i && !(bell_q && bell_qid_q == op_qid_i)
                && !(bell_apply_i && bell_qid_i == op_qid_i)) begin
              pending_q[op_qid_i] <= 1'b0;
            end
          end
          QOP_LINK: begin
            fetching_q[op_qid_i] <= 1'b0;
            if (link_has_slot_i) nonempty_q[op_qid_i] <= 1'b1;
            if (link_stop_i) stopped_q[op_qid_i] <= 1'b1;
          end
          QOP_RET: begin
            if (halt_fault_i) halted_q[op_qid_i] <= 1'b1;
            if (clear_nonempty_i) nonempty_q[op_qid_i] <= 1'b0;
          end
          default: begin
            if (op_write_i) begin
              halted_q[op_qid_i]   <= 1'b0;
              stopped_q[op_qid_i]  <= 1'b0;
              restart_q[op_qid_i]  <= 1'b0;
              bme_halt_q[op_qid_i] <= 1'b0;
              pending_q[op_qid_i]  <= 1'b1;
            end
          end
        endcase
      end

      // Halt the enabled queues of a function that loses bus mastering
      for (int f = 0; f < NumFunc; f++) begin
        if (bme_fall[f]) begin
          halted_q[f*QueuesPerFunc +: QueuesPerFunc] <= halted_q[f*QueuesPerFunc +: QueuesPerFunc]
                                                        | enable_q[f*QueuesPerFunc +: QueuesPerFunc];
          bme_halt_q[f*QueuesPerFunc +: QueuesPerFunc] <= enable_q[f*QueuesPerFunc +: QueuesPerFunc]
                                                          & ~halted_q[f*QueuesPerFunc +: QueuesPerFunc];
          bme_fault_q[f*QueuesPerFunc +: QueuesPerFunc] <= enable_q[f*QueuesPerFunc +: QueuesPerFunc]
                                                           & ~halted_q[f*QueuesPerFunc +: QueuesPerFunc];
        end
      end
      if (bme_emit_o) bme_fault_q[bme_qid_o] <= 1'b0;

      // Scrub every queue of a function at once
      for (int f = 0; f < NumFunc; f++) begin
        if (func_scrub_i[f]) begin
          bme_halt_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          bme_fault_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          valid_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          tail_valid_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          enable_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          halted_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          stopped_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          pending_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          fetching_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          nonempty_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          restart_q[f*QueuesPerFunc+:QueuesPerFunc] <= '0;
          log2_q[f*QueuesPerFunc+:QueuesPerFunc] <= {QueuesPerFunc{4'(MinRingLog2)}};
        end
      end
    end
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
  `BSP_ASSERT_STABLE(FlagsRestartHeld, restart_valid_q, restart_grant_i, restart_qid_q)
`endif

endmodule
