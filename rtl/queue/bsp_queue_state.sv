// Queue registers, doorbells and queue state

`include "bsp_assert.svh"

module bsp_queue_state
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register bus
    input  logic     reg_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_ack_o,
    output reg_rsp_t reg_rsp_o,

    // Function state
    input func_mask_t func_enabled_i,
    input func_mask_t func_bme_i,
    input func_mask_t func_teardown_i,
    input func_mask_t func_scrub_i,
    input func_mask_t regs_busy_i,
    input func_mask_t func_release_i,

    // Fetch issue
    input  func_mask_t                               fetch_room_i,
    input  logic       [NumFunc-1:0][DescCountW-1:0] fetch_cap_i,
    input  logic       [NumFunc-1:0][SlotCountW-1:0] fetch_allow_i,
    output logic                                     fetch_op_valid_o,
    output fetch_op_t                                fetch_op_o,

    // Slot lists
    input  logic     link_valid_i,
    output logic     link_ready_o,
    input  link_op_t link_i,
    output logic     link_done_o,
    input  logic     chain_valid_i,
    input  slot_t    chain_prev_i,
    input  slot_t    chain_next_i,
    input  logic     alloc_valid_i,
    input  slot_t    alloc_slot_i,

    // Retirement
    input  logic                      ret_valid_i,
    output logic                      ret_ready_o,
    input  ret_op_t                   ret_i,
    output logic                      ret_done_o,
    output ret_rsp_t                  ret_rsp_o,
    output logic                      free_valid_o,
    output slot_t                     free_slot_o,
    output func_t                     free_func_o,
    output logic       [ NumSlot-1:0] first_o,
    output logic                      first_set_o,
    output logic       [NumQueue-1:0] halted_o,
    output func_mask_t                work_o,

    // Register and halt faults
    output logic   [1:0] fault_valid_o,
    output fault_t [1:0] fault_o
);

  localparam int unsigned QstateW = $bits(qstate_t);
  localparam int unsigned LowW = SlotW / 2;
  localparam int unsigned HighW = SlotW - LowW;
  localparam logic [15:0] QueueRegEnd = FnQueueBase + 16'(NumQueue / NumFunc * FnQueueStride);
  localparam logic [15:0] DoorbellEnd = FnDoorbellBase + 16'(QueuesPerFunc * FnDoorbellStride);

  typedef enum logic [1:0] {
    RS_IDLE,
    RS_DECODE,
    RS_WAIT,
    RS_ACK
  } reg_state_e;

  // Decode a slot number in two halves, so every slot takes one AND of two predecoded lines
  function automatic logic [NumSlot-1:0] decode_slot(slot_t slot);
    logic [2**LowW-1:0] low;
    logic [2**HighW-1:0] high;
    for (int i = 0; i < 2 ** LowW; i++) low[i] = (slot[LowW-1:0] == LowW'(i));
    for (int j = 0; j < 2 ** HighW; j++) high[j] = (slot[SlotW-1:LowW] == HighW'(j));
    for (int s = 0; s < NumSlot; s++) decode_slot[s] = high[s/(2**LowW)] && low[s%(2**LowW)];
  endfunction

  // Per-queue flags
  logic [NumQueue-1:0] valid, tail_valid, enable, halted, stopped;
  logic [NumQueue-1:0] pending, fetching, nonempty, restart, bme_halt;
  logic [NumQueue-1:0][3:0] log2;
  logic bme_emit;
  qid_t bme_qid;

  // Per-slot list flops
  logic [NumSlot-1:0] first_q, linked_q;
  logic [NumSlot-1:0] alloc_hit, chain_hit, pop_hit, set_linked_hit, set_first_hit;
  logic pop;

  // Register front end
  reg_state_e reg_state_q;
  reg_req_t reg_q;
  logic reg_ack_q;
  reg_rsp_t reg_rsp_q;
  logic reg_is_queue, reg_is_bell;
  qid_t reg_qid;
  logic [2:0] reg_word;

  // Bus mastering in register order
  func_mask_t bme_last_q, bme_kept, bme_hold, bme_hold_q, bme_release, bme_ordered;

  // Doorbell
  logic bell_apply, bell_fault;
  qid_t bell_qid;
  ring_index_t bell_tail;

  // Engine
  logic a_fire;
  qop_e a_op;
  qid_t a_qid;
  logic b_valid_q;
  qop_e b_op_q;
  qid_t b_qid_q;
  // The queue number is carried separately in b_qid_q
  /* verilator lint_off UNUSEDSIGNAL */
  link_op_t b_link_q;
  ret_op_t b_ret_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DescCountW-1:0] b_cap_q;
  logic [SlotCountW-1:0] pick_share, b_share_q;
  logic [1:0] fetch_cooldown_q;
  logic pick_valid, pick_taken;
  qid_t pick_qid;
  logic [NumQueue-1:0] eligible, active;
  func_mask_t func_ok, func_held, func_ready, work_q;
  logic fetch_grant;

  // Memories
  qstate_t sram_rdata, st, st_new;
  logic sram_req, sram_write;
  qid_t sram_addr;
  ring_index_t tail_rdata, b_tail;
  logic tail_wr_en;
  qid_t tail_wr_addr;
  ring_index_t tail_wr_data;
  slot_t next_rdata;
  logic next_wr_en;
  slot_t next_wr_addr, next_wr_data;

  // Stage B results
  logic b_write;
  logic [63:0] b_rdata, b_merged;
  logic enable_rise;
  logic [DescCountW-1:0] fetch_count;
  ring_index_t fetch_ahead;
  logic size_fault, halt_fault;
  logic op_halt;
  logic set_first, clear_nonempty, restart_apply;
  slot_t set_first_slot;
  logic  set_linked;
  slot_t set_linked_slot;

  // Decode the captured access
  always_comb begin
    reg_qid = '0;
    reg_word = reg_q.addr[5:3];
    reg_is_queue = 1'b0;
    reg_is_bell = 1'b0;
    if (!reg_q.mgmt && reg_q.addr < QueueRegEnd && reg_word < 3'd4) begin
      reg_is_queue = 1'b1;
      reg_qid = qid(reg_q.func, queue_t'(reg_q.addr[15:6]));
    end
    if (!reg_q.mgmt && reg_q.addr >= FnDoorbellBase && reg_q.addr < DoorbellEnd) begin
      reg_is_bell = 1'b1;
      reg_qid = qid(reg_q.func, queue_t'(reg_q.addr[15:3]));
    end
  end

  // Apply a doorbell
  always_comb begin
    bell_qid   = reg_qid;
    bell_tail  = reg_q.wdata[15:0];
    bell_apply = 1'b0;
    bell_fault = 1'b0;
    if (reg_state_q == RS_DECODE && reg_is_bell && reg_q.write && reg_q.wstrb[3:0] != '0) begin
      if (reg_q.wstrb[1:0] != 2'b11 || !enable[bell_qid] || (bell_tail & ~ring_mask(
              log2[bell_qid]
          )) != '0) begin
        bell_fault = 1'b1;
      end else begin
        bell_apply = 1'b1;
      end
    end
  end

  // Step the register front end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_state_q <= RS_IDLE;
      reg_ack_q <= 1'b0;
      reg_rsp_q <= '0;
      reg_q <= '0;
    end else begin
      reg_ack_q <= 1'b0;
      unique case (reg_state_q)
        RS_IDLE: begin
          if (reg_valid_i) begin
            reg_q <= reg_req_i;
            reg_state_q <= RS_DECODE;
          end
        end
        RS_DECODE: begin
          if (reg_is_queue) begin
            if (a_fire && a_op == QOP_REG) reg_state_q <= RS_WAIT;
          end else begin
            reg_ack_q   <= 1'b1;
            reg_rsp_q   <= '{err: !reg_is_bell, rdata: '0};
            reg_state_q <= RS_ACK;
          end
        end
        RS_WAIT: begin
          if (b_valid_q && b_op_q == QOP_REG) begin
            reg_ack_q   <= 1'b1;
            reg_rsp_q   <= '{err: 1'b0, rdata: reg_q.write ? 64'b0 : b_rdata};
            reg_state_q <= RS_ACK;
          end
        end
        default: reg_state_q <= RS_IDLE;
      endcase
    end
  end

  assign reg_ack_o = reg_ack_q;
  assign reg_rsp_o = reg_rsp_q;

  // Choose queues that can fetch
  always_comb begin
    eligible = enable & ~halted & ~stopped & pending & ~fetching;
    func_ok  = func_enabled_i & func_bme_i & ~func_teardown_i & fetch_room_i;
    active   = eligible | fetching | nonempty;
  end

  // Flag functions with work for the slot split
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      func_held[f] = |(fetching[f*QueuesPerFunc+:QueuesPerFunc]
                       | nonempty[f*QueuesPerFunc+:QueuesPerFunc]);
      func_ready[f] = |eligible[f*QueuesPerFunc+:QueuesPerFunc];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) work_q <= '0;
    else work_q <= func_held | (func_ready & func_enabled_i & func_bme_i & ~func_teardown_i);
  end

  assign work_o = work_q;

  bsp_queue_pick u_pick (
      .clk_i,
      .rst_ni,
      .eligible_i(eligible),
      .active_i  (active),
      .func_ok_i (func_ok),
      .allow_i   (fetch_allow_i),
      .valid_o   (pick_valid),
      .qid_o     (pick_qid),
      .share_o   (pick_share),
      .taken_i   (pick_taken)
  );

  // Issue one operation every other cycle on the single-port state SRAM
  always_comb begin
    a_fire = 1'b0;
    a_op = QOP_REG;
    a_qid = reg_qid;
    link_ready_o = 1'b0;
    ret_ready_o = 1'b0;
    fetch_grant = 1'b0;
    if (!b_valid_q) begin
      if (reg_state_q == RS_DECODE && reg_is_queue) begin
        a_fire = 1'b1;
      end else if (ret_valid_i) begin
        a_fire = 1'b1;
        a_op = QOP_RET;
        a_qid = ret_i.qid;
        ret_ready_o = 1'b1;
      end else if (link_valid_i) begin
        a_fire = 1'b1;
        a_op = QOP_LINK;
        a_qid = link_i.qid;
        link_ready_o = 1'b1;
      end else if (pick_valid && eligible[pick_qid] && func_ok[qid_func(
              pick_qid
          )] && fetch_cooldown_q == '0) begin
        a_fire = 1'b1;
        a_op = QOP_FETCH;
        a_qid = pick_qid;
        fetch_grant = 1'b1;
      end
    end
  end

  // Drop a stale pick so the pipeline refills
  assign pick_taken = pick_valid && !b_valid_q && (fetch_grant || !eligible[pick_qid]
                      || !func_ok[qid_func(
      pick_qid
  )]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_op_q <= QOP_REG;
      b_qid_q <= '0;
      b_link_q <= '0;
      b_ret_q <= '0;
      b_cap_q <= '0;
      b_share_q <= '0;
      fetch_cooldown_q <= '0;
    end else begin
      b_valid_q <= a_fire;
      if (a_fire) begin
        b_op_q    <= a_op;
        b_qid_q   <= a_qid;
        b_link_q  <= link_i;
        b_ret_q   <= ret_i;
        b_cap_q   <= fetch_cap_i[qid_func(a_qid)];
        b_share_q <= pick_share;
      end
      if (b_valid_q && b_op_q == QOP_FETCH) fetch_cooldown_q <= 2'd2;
      else if (fetch_cooldown_q != '0) fetch_cooldown_q <= fetch_cooldown_q - 1'b1;
    end
  end

  // State memories
  assign sram_req   = a_fire || b_write;
  assign sram_write = b_write;
  assign sram_addr  = b_write ? b_qid_q : a_qid;

  bsp_ram_1p #(
      .Width(QstateW),
      .Depth(NumQueue)
  ) u_state_ram (
      .clk_i,
      .req_i  (sram_req),
      .write_i(sram_write),
      .addr_i (sram_addr),
      .wdata_i(st_new),
      .rdata_o(sram_rdata)
  );

  assign tail_wr_en   = bell_apply;
  assign tail_wr_addr = bell_qid;
  assign tail_wr_data = bell_tail;

  bsp_ram_1r1w #(
      .Width(RingIndexW),
      .Depth(NumQueue)
  ) u_tail_ram (
      .clk_i,
      .rd_en_i  (a_fire),
      .rd_addr_i(a_qid),
      .rd_data_o(tail_rdata),
      .wr_en_i  (tail_wr_en),
      .wr_addr_i(tail_wr_addr),
      .wr_data_i(tail_wr_data)
  );

  assign next_wr_en   = chain_valid_i || set_linked;
  assign next_wr_addr = set_linked ? set_linked_slot : chain_prev_i;
  assign next_wr_data = set_linked ? b_link_q.first : chain_next_i;

  bsp_ram_1r1w #(
      .Width(SlotW),
      .Depth(NumSlot)
  ) u_next_ram (
      .clk_i,
      .rd_en_i  (a_fire),
      .rd_addr_i(ret_i.slot),
      .rd_data_o(next_rdata),
      .wr_en_i  (next_wr_en),
      .wr_addr_i(next_wr_addr),
      .wr_data_i(next_wr_data)
  );

  // Run the operation in stage B
  assign st = valid[b_qid_q] ? sram_rdata : QstateReset;
  assign b_tail = tail_valid[b_qid_q] ? tail_rdata : '0;

  bsp_queue_op u_op (
      .clk_i,
      .rst_ni,
      .valid_i          (b_valid_q),
      .op_i             (b_op_q),
      .state_i          (st),
      .tail_i           (b_tail),
      .log2_i           (log2[b_qid_q]),
      .enable_i         (enable[b_qid_q]),
      .halted_i         (halted[b_qid_q]),
      .nonempty_i       (nonempty[b_qid_q]),
      .fetching_i       (fetching[b_qid_q]),
      .restart_i        (restart[b_qid_q]),
      .bme_halt_i       (bme_halt[b_qid_q]),
      .reg_word_i       (reg_word[1:0]),
      .reg_write_i      (reg_q.write),
      .reg_wdata_i      (reg_q.wdata),
      .reg_wstrb_i      (reg_q.wstrb),
      .fetch_cap_i      (b_cap_q),
      .fetch_share_i    (b_share_q),
      .link_has_slot_i  (b_link_q.has_slot),
      .link_first_i     (b_link_q.first),
      .link_last_i      (b_link_q.last),
      .ret_pop_i        (b_ret_q.kind == RO_POP),
      .ret_advance_i    (b_ret_q.advance),
      .ret_halt_i       (b_ret_q.halt),
      .ret_code_i       (b_ret_q.code),
      .ret_linked_i     (|(linked_q & pop_hit)),
      .ret_next_i       (next_rdata),
      .state_o          (st_new),
      .write_o          (b_write),
      .rdata_o          (b_rdata),
      .merged_o         (b_merged),
      .enable_rise_o    (enable_rise),
      .fetch_count_o    (fetch_count),
      .fetch_ahead_o    (fetch_ahead),
      .size_fault_o     (size_fault),
      .halt_fault_o     (halt_fault),
      .set_first_o      (set_first),
      .set_first_slot_o (set_first_slot),
      .set_linked_o     (set_linked),
      .set_linked_slot_o(set_linked_slot),
      .clear_nonempty_o (clear_nonempty),
      .restart_apply_o  (restart_apply)
  );

  // Hold a bus-master clear back from the flags while register writes taken before it are still
  // on their way, so a queue enabled or restarted by them is halted as if they came first. The
  // flags see a low cycle on release even if bus mastering has come back by then.
  assign bme_hold = ((bme_last_q & ~bme_kept) | bme_hold_q) & regs_busy_i;
  assign bme_release = bme_hold_q & ~regs_busy_i;
  assign bme_ordered = (bme_kept | bme_hold) & ~bme_release;

  // Count a VF outside the enabled set as keeping bus mastering. Leaving the set scrubs the
  // function, so it must not halt the queues and log a halt fault for each as a clear would.
  assign bme_kept = func_bme_i | ~func_enabled_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bme_last_q <= '0;
      bme_hold_q <= '0;
    end else begin
      bme_last_q <= bme_kept;
      bme_hold_q <= bme_hold;
    end
  end

  // Keep the flags of every queue
  bsp_queue_flags u_flags (
      .clk_i,
      .rst_ni,
      .func_bme_i      (bme_ordered),
      .func_scrub_i,
      .func_release_i,
      .bell_apply_i    (bell_apply),
      .bell_qid_i      (bell_qid),
      .op_valid_i      (b_valid_q),
      .op_i            (b_op_q),
      .op_qid_i        (b_qid_q),
      .op_write_i      (b_write),
      .ctrl_write_i    (reg_q.write && reg_word[1:0] == 2'd2),
      .ctrl_enable_i   (b_merged[QcEnableBit]),
      .ctrl_log2_i     (b_merged[QcLog2SizeLsb+:4]),
      .ctrl_restart_i  (reg_q.wstrb[2] && reg_q.wdata[QcRestartBit]),
      .restart_apply_i (restart_apply),
      .enable_rise_i   (enable_rise),
      .size_fault_i    (size_fault),
      .fetch_started_i (fetch_count != '0),
      .fetch_all_i     (RingIndexW'(fetch_count) == fetch_ahead),
      .link_has_slot_i (b_link_q.has_slot),
      .link_stop_i     (b_link_q.stop),
      .halt_fault_i    (halt_fault),
      .clear_nonempty_i(clear_nonempty),
      .valid_o         (valid),
      .tail_valid_o    (tail_valid),
      .enable_o        (enable),
      .halted_o        (halted),
      .stopped_o       (stopped),
      .pending_o       (pending),
      .fetching_o      (fetching),
      .nonempty_o      (nonempty),
      .restart_o       (restart),
      .bme_halt_o      (bme_halt),
      .log2_o          (log2),
      .bme_emit_o      (bme_emit),
      .bme_qid_o       (bme_qid)
  );

  // Update the slot list flops, later rules win
  assign alloc_hit = decode_slot(alloc_slot_i);
  assign chain_hit = decode_slot(chain_prev_i);
  assign pop_hit = decode_slot(b_ret_q.slot);
  assign set_linked_hit = decode_slot(set_linked_slot);
  assign set_first_hit = decode_slot(set_first_slot);
  assign pop = b_valid_q && b_op_q == QOP_RET && b_ret_q.kind == RO_POP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      linked_q <= '0;
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        if (alloc_valid_i && alloc_hit[s]) begin
          first_q[s]  <= 1'b0;
          linked_q[s] <= 1'b0;
        end
        if (chain_valid_i && chain_hit[s]) linked_q[s] <= 1'b1;
        if (pop && pop_hit[s]) begin
          first_q[s]  <= 1'b0;
          linked_q[s] <= 1'b0;
        end
        if (set_linked && set_linked_hit[s]) linked_q[s] <= 1'b1;
        if (set_first && set_first_hit[s]) first_q[s] <= 1'b1;
      end
    end
  end

  // Report results
  assign op_halt = halt_fault || size_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_op_valid_o <= 1'b0;
      fetch_op_o <= '0;
      fault_valid_o <= '0;
      fault_o <= '0;
    end else begin
      fetch_op_valid_o <= b_valid_q && b_op_q == QOP_FETCH && fetch_count != '0;
      fetch_op_o <= '{
          func: qid_func(b_qid_q),
          qid: b_qid_q,
          base: st.desc_base,
          index: st.fetch,
          count: fetch_count
      };
      fault_valid_o[0] <= bell_fault || size_fault;
      fault_o[0] <= '{
          func: qid_func(bell_fault ? bell_qid : b_qid_q),
          qnum: qid_queue(bell_fault ? bell_qid : b_qid_q),
          kind: bell_fault ? FK_DOORBELL : FK_DESC,
          addr: bell_fault ? {32'b0, reg_q.wdata[31:0]} : 64'b0
      };
      // A bad ring size at enable halts the queue too
      fault_valid_o[1] <= halt_fault || size_fault || bme_emit;
      fault_o[1] <= '{
          func: qid_func(op_halt ? b_qid_q : bme_qid),
          qnum: qid_queue(op_halt ? b_qid_q : bme_qid),
          kind: FK_QUEUE_HALT,
          addr: op_halt ? {48'b0, st.head} : 64'b0
      };
    end
  end

  assign link_done_o = b_valid_q && b_op_q == QOP_LINK;
  assign ret_done_o = b_valid_q && b_op_q == QOP_RET;
  assign ret_rsp_o = '{
          cpl_base: st.cpl_base,
          head: st.head,
          phase: st.phase,
          vector: st.vector
      };
  assign free_valid_o = b_valid_q && b_op_q == QOP_RET && b_ret_q.kind == RO_POP;
  assign free_slot_o = b_ret_q.slot;
  assign free_func_o = qid_func(b_qid_q);
  assign first_o = first_q;
  assign first_set_o = set_first;
  assign halted_o = halted;

`ifndef SYNTHESIS
  `BSP_ASSERT(StateNextWriteOne, !(chain_valid_i && set_linked))
  `BSP_ASSERT(StateOneOpInFlight, b_valid_q |-> !a_fire)
  `BSP_ASSERT(StateOneHaltCause, !(halt_fault && size_fault))
  `BSP_ASSERT(StateAckWithValid, reg_ack_o |-> reg_valid_i)
  `BSP_ASSERT(StatePopIsFirst, free_valid_o |-> first_q[free_slot_o])
  `BSP_ASSERT(StateRetValidHold, ret_valid_i && !ret_ready_o |=> ret_valid_i && $stable(ret_i))
  `BSP_ASSERT(StateLinkValidHold, link_valid_i && !link_ready_o |=> link_valid_i && $stable(link_i))
`endif

endmodule
