// Descriptor hand-off to the scheduler

`include "bsp_assert.svh"

module bsp_queue_handoff
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Function and queue state
    input func_mask_t                func_enabled_i,
    input func_mask_t                func_teardown_i,
    input func_mask_t                func_scrub_i,
    input logic       [NumQueue-1:0] halted_i,
    input logic       [ NumSlot-1:0] first_i,
    input logic                      first_set_i,

    // Descriptors from intake
    input logic        slot_write_valid_i,
    // Each user keeps only its own fields of a slot write
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_write_t slot_write_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        append_valid_i,
    input ctx_t        append_ctx_i,
    input slot_t       append_slot_i,

    // Scheduler
    output logic               work_valid_o,
    input  logic               work_ready_i,
    output work_t              work_o,
    input  logic  [NumCtx-1:0] stage_free_i,

    // Descriptors ended without requests
    output logic  skip_valid_o,
    output slot_t skip_slot_o,

    // Slots given to the scheduler and functions with descriptors here
    output logic       [NumSlot-1:0] sent_o,
    output func_mask_t               busy_o
);

  localparam int unsigned WorkEntryW = $bits(work_entry_t);

  typedef enum logic [1:0] {
    H_IDLE,
    H_CHECK,
    H_SEND
  } handoff_state_e;

  // Lists per context
  slot_t [NumCtx-1:0] head_q, tail_q;
  logic [NumCtx-1:0] nonempty_q, fence_wait_q;
  logic [NumSlot-1:0] fence_q, sent_q;
  func_mask_t engaged;

  // Pick
  logic turn_q;
  logic [1:0][FuncW-1:0] pointer_q;
  logic pick_valid, pick_valid_q;
  logic [FuncW-1:0] pick_func;
  ctx_t pick_ctx_q;
  logic [NumCtx-1:0] eligible;

  // Engine
  handoff_state_e state_q;
  ctx_t cur_ctx_q;
  slot_t cur_slot_q, cur_slot;
  slot_t next_q, next_now;
  logic next_seen_q;
  logic start, pop, skip, hold, watch;
  work_entry_t entry;
  work_t work_q;

  // List memory
  logic next_wr_en;
  slot_t next_wr_addr, next_rdata;
  logic append_to_tail;
  logic [WorkEntryW-1:0] entry_rdata;

  // Find contexts that can take a descriptor, leaving the lists of functions in teardown
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      eligible[c] = nonempty_q[c] && !fence_wait_q[c] && !func_teardown_i[c % NumFunc]
                    && (stage_free_i[c] || !func_enabled_i[c % NumFunc]);
    end
  end

  bsp_rr_arb #(
      .NumReq(NumFunc)
  ) u_rr (
      .clk_i,
      .rst_ni,
      .req_i  (eligible[turn_q*NumFunc+:NumFunc]),
      .ptr_i  (pointer_q[turn_q]),
      .valid_o(pick_valid),
      .grant_o(),
      .index_o(pick_func)
  );

  // Register the pick and check it again before use
  assign start = state_q == H_IDLE && pick_valid_q && eligible[pick_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      pointer_q <= '0;
      pick_valid_q <= 1'b0;
      pick_ctx_q <= '0;
    end else begin
      turn_q <= !turn_q;
      pick_valid_q <= pick_valid && !start;
      pick_ctx_q <= ctx_t'({turn_q, pick_func});
      if (start) pointer_q[pick_ctx_q[CtxW-1]] <= pick_ctx_q[FuncW-1:0] + 1'b1;
    end
  end

  // Read the head descriptor and its successor
  assign cur_slot = start ? head_q[pick_ctx_q] : cur_slot_q;

  bsp_ram_1r1w #(
      .Width(WorkEntryW),
      .Depth(NumSlot)
  ) u_work_ram (
      .clk_i,
      .rd_en_i(start),
      .rd_addr_i(head_q[pick_ctx_q]),
      .rd_data_o(entry_rdata),
      .wr_en_i(slot_write_valid_i),
      .wr_addr_i(slot_write_i.slot),
      .wr_data_i({
        slot_write_i.qid, slot_write_i.host_iova, slot_write_i.dev_off, slot_write_i.length
      })
  );

  bsp_ram_1r1w #(
      .Width(SlotW),
      .Depth(NumSlot)
  ) u_next_ram (
      .clk_i,
      .rd_en_i  (start),
      .rd_addr_i(head_q[pick_ctx_q]),
      .rd_data_o(next_rdata),
      .wr_en_i  (next_wr_en),
      .wr_addr_i(next_wr_addr),
      .wr_data_i(append_slot_i)
  );

  assign entry = work_entry_t'(entry_rdata);

  // Decide what to do with the head descriptor
  always_comb begin
    skip = 1'b0;
    hold = 1'b0;
    if (state_q == H_CHECK) begin
      if (halted_i[entry.qid] || func_teardown_i[qid_func(
              entry.qid
          )] || !func_enabled_i[qid_func(
              entry.qid
          )]) begin
        skip = 1'b1;
      end else if (fence_q[cur_slot_q] && !first_i[cur_slot_q]) begin
        hold = 1'b1;
      end
    end
    pop = skip || (state_q == H_SEND && work_ready_i);
  end

  // Catch a successor written after the read
  assign watch = next_wr_en && next_wr_addr == cur_slot;

  always_comb begin
    if (watch) next_now = append_slot_i;
    else if (state_q == H_CHECK && !next_seen_q) next_now = next_rdata;
    else next_now = next_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= H_IDLE;
      cur_ctx_q <= '0;
      cur_slot_q <= '0;
      next_q <= '0;
      next_seen_q <= 1'b0;
      work_q <= '0;
    end else begin
      unique case (state_q)
        H_IDLE: begin
          if (start) begin
            cur_ctx_q <= pick_ctx_q;
            cur_slot_q <= head_q[pick_ctx_q];
            state_q <= H_CHECK;
          end
        end
        H_CHECK: begin
          if (!next_seen_q) next_q <= next_rdata;
          work_q <= '{
              func: qid_func(entry.qid),
              qnum: qid_queue(entry.qid),
              slot: cur_slot_q,
              dir: dir_e'({1'b0, cur_ctx_q[CtxW-1]}),
              host_iova: entry.host_iova,
              dev_off: entry.dev_off,
              length: entry.length
          };
          if (skip || hold) state_q <= H_IDLE;
          else state_q <= H_SEND;
        end
        default: begin
          if (work_ready_i) state_q <= H_IDLE;
        end
      endcase
      if (start) next_seen_q <= watch;
      else if (watch) next_seen_q <= 1'b1;
      if (watch) next_q <= append_slot_i;
    end
  end

  assign work_valid_o = state_q == H_SEND;
  assign work_o = work_q;
  assign skip_valid_o = skip;
  assign skip_slot_o = cur_slot_q;

  // Note the functions the engine is working on
  always_comb begin
    engaged = '0;
    if (start) engaged[pick_ctx_q[FuncW-1:0]] = 1'b1;
    if (state_q != H_IDLE) engaged[cur_ctx_q[FuncW-1:0]] = 1'b1;
    for (int f = 0; f < NumFunc; f++) begin
      busy_o[f] = engaged[f] || nonempty_q[f] || nonempty_q[NumFunc+f];
    end
  end

  // Append and pop the context lists
  assign append_to_tail = append_valid_i && nonempty_q[append_ctx_i]
                          && !(pop && append_ctx_i == cur_ctx_q
                               && head_q[cur_ctx_q] == tail_q[cur_ctx_q]);
  assign next_wr_en = append_to_tail;
  assign next_wr_addr = tail_q[append_ctx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      nonempty_q <= '0;
      fence_wait_q <= '0;
      fence_q <= '0;
    end else begin
      if (pop) begin
        if (head_q[cur_ctx_q] == tail_q[cur_ctx_q]) nonempty_q[cur_ctx_q] <= 1'b0;
        else head_q[cur_ctx_q] <= next_now;
      end
      if (append_valid_i) begin
        tail_q[append_ctx_i] <= append_slot_i;
        nonempty_q[append_ctx_i] <= 1'b1;
        if (!append_to_tail) head_q[append_ctx_i] <= append_slot_i;
      end

      // Retry fenced heads whenever some descriptor becomes the oldest of its queue
      if (first_set_i) fence_wait_q <= '0;
      else if (hold) fence_wait_q[cur_ctx_q] <= 1'b1;

      if (slot_write_valid_i) fence_q[slot_write_i.slot] <= slot_write_i.fence;

      // Drop both lists of a function in teardown at once. Their slots are released as a group.
      for (int f = 0; f < NumFunc; f++) begin
        if (func_scrub_i[f] || (func_teardown_i[f] && !engaged[f])) begin
          nonempty_q[f] <= 1'b0;
          nonempty_q[NumFunc+f] <= 1'b0;
          fence_wait_q[f] <= 1'b0;
          fence_wait_q[NumFunc+f] <= 1'b0;
        end
      end
    end
  end

  // Mark slots whose descriptor the scheduler took
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      if (state_q == H_SEND && work_ready_i) sent_q[cur_slot_q] <= 1'b1;
      if (slot_write_valid_i) sent_q[slot_write_i.slot] <= 1'b0;
    end
  end

  assign sent_o = sent_q;

`ifndef SYNTHESIS
  `BSP_ASSERT_STABLE(HandoffWorkStable, work_valid_o, work_ready_i, work_o)
  `BSP_ASSERT(HandoffWorkCtx, work_valid_o |-> work_o.func == cur_ctx_q[FuncW-1:0])
  `BSP_ASSERT(HandoffPopHead, pop |-> nonempty_q[cur_ctx_q] && head_q[cur_ctx_q] == cur_slot_q)
  `BSP_ASSERT(HandoffAppendNew, append_valid_i |-> !(pop && append_slot_i == cur_slot_q))
`endif

endmodule
