// Queue registers, doorbells and queue state

`include "bsp_assert.svh"

module bsp_queue_state
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // Register bus
  input  logic                              reg_valid_i,
  input  reg_req_t                          reg_req_i,
  output logic                              reg_ack_o,
  output reg_rsp_t                          reg_rsp_o,

  // Function state
  input  func_mask_t                        func_enabled_i,
  input  func_mask_t                        func_bme_i,
  input  func_mask_t                        func_teardown_i,
  input  func_mask_t                        func_scrub_i,

  // Fetch issue
  input  func_mask_t                        fetch_room_i,
  input  logic [NumFunc-1:0][DescCountW-1:0] fetch_cap_i,
  input  logic                              fetch_ready_i,
  output logic                              fetch_op_valid_o,
  output fetch_op_t                         fetch_op_o,

  // Slot lists
  input  logic                              link_valid_i,
  output logic                              link_ready_o,
  input  link_op_t                          link_i,
  output logic                              link_done_o,
  input  logic                              chain_valid_i,
  input  slot_t                             chain_prev_i,
  input  slot_t                             chain_next_i,
  input  logic                              alloc_valid_i,
  input  slot_t                             alloc_slot_i,

  // Retirement
  input  logic                              ret_valid_i,
  output logic                              ret_ready_o,
  input  ret_op_t                           ret_i,
  output logic                              ret_done_o,
  output ret_rsp_t                          ret_rsp_o,
  output logic                              free_valid_o,
  output slot_t                             free_slot_o,
  output func_t                             free_func_o,
  output logic [NumSlot-1:0]                first_o,
  output logic                              first_set_o,
  output logic [NumQueue-1:0]               halted_o,

  // Register and halt faults
  output logic [1:0]                        fault_valid_o,
  output fault_t [1:0]                      fault_o
);

  localparam int unsigned QstateW = $bits(qstate_t);
  localparam logic [15:0] QueueRegEnd = FnQueueBase + 16'(NumQueue / NumFunc * FnQueueStride);
  localparam logic [15:0] DoorbellEnd = FnDoorbellBase + 16'(QueuesPerFunc * FnDoorbellStride);

  typedef enum logic [2:0] {
    OP_REG,
    OP_FETCH,
    OP_LINK,
    OP_RET,
    OP_RESTART
  } op_e;

  typedef enum logic [1:0] {
    RS_IDLE,
    RS_DECODE,
    RS_WAIT,
    RS_ACK
  } reg_state_e;

  // Per-queue flops
  logic [NumQueue-1:0] valid_q, tail_valid_q, enable_q, halted_q, stopped_q;
  logic [NumQueue-1:0] pending_q, fetching_q, nonempty_q, restart_q, bme_halt_q, bme_fault_q;
  func_mask_t bme_q, bme_fall;
  logic [FuncW-1:0] bme_scan_q;
  logic [QueuesPerFunc-1:0] bme_scan_bits;
  logic bme_hit, bme_emit;
  logic [QueueW-1:0] bme_index;
  qid_t bme_qid;
  logic [NumQueue-1:0][3:0] log2_q;

  // Per-slot list flops
  logic [NumSlot-1:0] first_q, linked_q;

  // Register front end
  reg_state_e reg_state_q;
  reg_req_t reg_q;
  logic reg_ack_q;
  reg_rsp_t reg_rsp_q;
  logic reg_is_queue, reg_is_bell;
  qid_t reg_qid;
  logic [2:0] reg_word;

  // Doorbell
  logic bell_apply, bell_fault, bell_q;
  qid_t bell_qid, bell_qid_q;
  ring_index_t bell_tail;

  // Engine
  logic a_fire;
  op_e a_op;
  qid_t a_qid;
  logic b_valid_q;
  op_e b_op_q;
  qid_t b_qid_q;
  // The queue number is carried separately in b_qid_q
  /* verilator lint_off UNUSEDSIGNAL */
  link_op_t b_link_q;
  ret_op_t b_ret_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DescCountW-1:0] b_cap_q;
  logic [1:0] fetch_cooldown_q;
  logic pick_valid, pick_taken;
  qid_t pick_qid;
  logic [NumQueue-1:0] eligible;
  func_mask_t func_ok;
  logic fetch_grant, restart_grant;

  // Restart scan
  logic [FuncW-1:0] scan_func_q;
  logic restart_valid_q;
  qid_t restart_qid_q;
  logic [QueuesPerFunc-1:0] scan_ready;
  logic scan_hit;
  logic [QueueW-1:0] scan_index;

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
  ring_index_t b_mask;
  logic [3:0] b_log2;
  logic [63:0] b_rdata, b_merged;
  logic enable_rise;
  logic [DescCountW-1:0] fetch_count;
  ring_index_t fetch_ahead;
  logic size_fault, halt_fault;
  logic set_first, clear_nonempty;
  slot_t set_first_slot;
  logic set_linked;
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
    bell_qid = reg_qid;
    bell_tail = reg_q.wdata[15:0];
    bell_apply = 1'b0;
    bell_fault = 1'b0;
    if (reg_state_q == RS_DECODE && reg_is_bell && reg_q.write && reg_q.wstrb[3:0] != '0
        && !func_teardown_i[reg_q.func]) begin
      if (reg_q.wstrb[1:0] != 2'b11 || !enable_q[bell_qid]
          || (bell_tail & ~ring_mask(log2_q[bell_qid])) != '0) begin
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
            if (a_fire && a_op == OP_REG) reg_state_q <= RS_WAIT;
          end else begin
            reg_ack_q <= 1'b1;
            reg_rsp_q <= '{err: !reg_is_bell, rdata: '0};
            reg_state_q <= RS_ACK;
          end
        end
        RS_WAIT: begin
          if (b_valid_q && b_op_q == OP_REG) begin
            reg_ack_q <= 1'b1;
            reg_rsp_q <= '{err: 1'b0, rdata: reg_q.write ? 64'b0 : b_rdata};
            reg_state_q <= RS_ACK;
          end
        end
        default: reg_state_q <= RS_IDLE;
      endcase
    end
  end

  assign reg_ack_o = reg_ack_q;
  assign reg_rsp_o = reg_rsp_q;

  // Watch bus mastering fall
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bme_q <= '0;
    else bme_q <= func_bme_i;
  end

  assign bme_fall = bme_q & ~func_bme_i;

  // Raise one halt fault per queue stopped by a bus-master clear, scanning one function a cycle
  always_comb begin
    bme_scan_bits = bme_fault_q[bme_scan_q*QueuesPerFunc +: QueuesPerFunc];
    bme_hit = |bme_scan_bits;
    bme_index = '0;
    for (int q = QueuesPerFunc - 1; q >= 0; q--) begin
      if (bme_scan_bits[q]) bme_index = QueueW'(q);
    end
    bme_qid = qid(func_t'(bme_scan_q), bme_index);
    bme_emit = bme_hit && !halt_fault;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bme_scan_q <= '0;
    else if (!bme_hit) bme_scan_q <= bme_scan_q + 1'b1;
  end

  // Choose queues that can fetch
  always_comb begin
    eligible = enable_q & ~halted_q & ~stopped_q & pending_q & ~fetching_q;
    func_ok = func_enabled_i & func_bme_i & ~func_teardown_i & fetch_room_i;
  end

  bsp_queue_pick u_pick (
    .clk_i,
    .rst_ni,
    .eligible_i(eligible),
    .func_ok_i (func_ok),
    .valid_o   (pick_valid),
    .qid_o     (pick_qid),
    .taken_i   (pick_taken)
  );

  // Scan one function per cycle for restarts that can run
  always_comb begin
    scan_ready = '0;
    for (int q = 0; q < QueuesPerFunc; q++) begin
      scan_ready[q] = restart_q[qid(func_t'(scan_func_q), queue_t'(q))]
                      && !nonempty_q[qid(func_t'(scan_func_q), queue_t'(q))]
                      && !fetching_q[qid(func_t'(scan_func_q), queue_t'(q))];
    end
    scan_hit = |scan_ready;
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
      if (restart_grant) restart_valid_q <= 1'b0;
    end else begin
      restart_valid_q <= scan_hit;
      restart_qid_q <= qid(func_t'(scan_func_q), queue_t'(scan_index));
      scan_func_q <= scan_func_q + 1'b1;
    end
  end

  // Issue one operation every other cycle on the single-port state SRAM
  always_comb begin
    a_fire = 1'b0;
    a_op = OP_REG;
    a_qid = reg_qid;
    link_ready_o = 1'b0;
    ret_ready_o = 1'b0;
    fetch_grant = 1'b0;
    restart_grant = 1'b0;
    if (!b_valid_q) begin
      if (reg_state_q == RS_DECODE && reg_is_queue) begin
        a_fire = 1'b1;
      end else if (ret_valid_i) begin
        a_fire = 1'b1;
        a_op = OP_RET;
        a_qid = ret_i.qid;
        ret_ready_o = 1'b1;
      end else if (link_valid_i) begin
        a_fire = 1'b1;
        a_op = OP_LINK;
        a_qid = link_i.qid;
        link_ready_o = 1'b1;
      end else if (pick_valid && eligible[pick_qid] && func_ok[qid_func(pick_qid)]
                   && fetch_ready_i && fetch_cooldown_q == '0) begin
        a_fire = 1'b1;
        a_op = OP_FETCH;
        a_qid = pick_qid;
        fetch_grant = 1'b1;
      end else if (restart_valid_q) begin
        a_fire = 1'b1;
        a_op = OP_RESTART;
        a_qid = restart_qid_q;
        restart_grant = 1'b1;
      end
    end
  end

  // Drop a stale pick so the pipeline refills
  assign pick_taken = pick_valid && !b_valid_q && (fetch_grant || !eligible[pick_qid]
                      || !func_ok[qid_func(pick_qid)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_op_q <= OP_REG;
      b_qid_q <= '0;
      b_link_q <= '0;
      b_ret_q <= '0;
      b_cap_q <= '0;
      fetch_cooldown_q <= '0;
      bell_q <= 1'b0;
      bell_qid_q <= '0;
    end else begin
      b_valid_q <= a_fire;
      if (a_fire) begin
        b_op_q <= a_op;
        b_qid_q <= a_qid;
        b_link_q <= link_i;
        b_ret_q <= ret_i;
        b_cap_q <= fetch_cap_i[qid_func(a_qid)];
      end
      if (b_valid_q && b_op_q == OP_FETCH) fetch_cooldown_q <= 2'd2;
      else if (fetch_cooldown_q != '0) fetch_cooldown_q <= fetch_cooldown_q - 1'b1;
      bell_q <= bell_apply;
      bell_qid_q <= bell_qid;
    end
  end

  // State memories
  assign sram_req = a_fire || b_write;
  assign sram_write = b_write;
  assign sram_addr = b_write ? b_qid_q : a_qid;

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

  assign tail_wr_en = bell_apply;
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

  assign next_wr_en = chain_valid_i || set_linked;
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

  assign enable_rise = b_merged[QcEnableBit] && !enable_q[b_qid_q];

  // Merge a register write into the current word
  function automatic logic [63:0] merge_bytes(logic [63:0] old, logic [63:0] wdata,
                                              logic [7:0] wstrb);
    logic [63:0] result;
    for (int i = 0; i < 8; i++) begin
      result[8*i +: 8] = wstrb[i] ? wdata[8*i +: 8] : old[8*i +: 8];
    end
    return result;
  endfunction

  // Run the operation in stage B
  always_comb begin
    st = valid_q[b_qid_q] ? sram_rdata : QstateReset;
    b_tail = tail_valid_q[b_qid_q] ? tail_rdata : '0;
    b_log2 = log2_q[b_qid_q];
    b_mask = ring_mask(b_log2);
    st_new = st;
    b_write = 1'b0;
    b_rdata = '0;
    b_merged = '0;
    fetch_ahead = '0;
    fetch_count = '0;
    size_fault = 1'b0;
    halt_fault = 1'b0;
    set_first = 1'b0;
    set_first_slot = '0;
    set_linked = 1'b0;
    set_linked_slot = '0;
    clear_nonempty = 1'b0;

    if (b_valid_q) begin
      unique case (b_op_q)
        OP_REG: begin
          unique case (reg_word[1:0])
            2'd0: b_rdata = {st.desc_base, 8'b0};
            2'd1: b_rdata = {st.cpl_base, 8'b0};
            2'd2: b_rdata = {16'b0, bme_halt_q[b_qid_q] ? ST_GATE_DROP : st.code, 6'b0,
                             nonempty_q[b_qid_q] || fetching_q[b_qid_q], halted_q[b_qid_q],
                             20'b0, st.vector, b_log2, 3'b0, enable_q[b_qid_q]};
            default: b_rdata = {16'b0, b_tail, 16'b0, st.head};
          endcase
          b_merged = merge_bytes(b_rdata, reg_q.wdata, reg_q.wstrb);
          if (reg_q.write) begin
            b_write = 1'b1;
            unique case (reg_word[1:0])
              2'd0: st_new.desc_base = b_merged[63:8];
              2'd1: st_new.cpl_base = b_merged[63:8];
              2'd2: begin
                st_new.vector = b_merged[QcVectorLsb +: MsixVecW];
                if (enable_rise) begin
                  st_new.head = '0;
                  st_new.fetch = '0;
                  st_new.phase = 1'b1;
                  st_new.code = ST_OK;
                  if (!size_legal(b_merged[QcLog2SizeLsb +: 4])) begin
                    size_fault = 1'b1;
                    st_new.code = ST_DESC_ERR;
                  end
                end
              end
              default: b_write = 1'b0;
            endcase
          end
        end

        OP_FETCH: begin
          fetch_ahead = (b_tail - st.fetch) & b_mask;
          fetch_count = DescCountW'(FetchMaxDesc - 32'(st.fetch[2:0]));
          if (fetch_ahead < RingIndexW'(fetch_count)) fetch_count = DescCountW'(fetch_ahead);
          if (b_cap_q < fetch_count) fetch_count = b_cap_q;
          st_new.fetch = (st.fetch + RingIndexW'(fetch_count)) & b_mask;
          b_write = fetch_count != '0;
        end

        OP_LINK: begin
          if (b_link_q.has_slot) begin
            b_write = 1'b1;
            st_new.last_slot = b_link_q.last;
            if (nonempty_q[b_qid_q]) begin
              set_linked = 1'b1;
              set_linked_slot = st.last_slot;
            end else begin
              set_first = 1'b1;
              set_first_slot = b_link_q.first;
            end
          end
        end

        OP_RET: begin
          // A record answers with the state, and the head moves only once its header is taken
          if (b_ret_q.kind == RO_POP) begin
            if (b_ret_q.advance) begin
              b_write = 1'b1;
              st_new.head = (st.head + 1'b1) & b_mask;
              if (st_new.head == '0) st_new.phase = !st.phase;
            end
            if (b_ret_q.halt && !halted_q[b_qid_q]) begin
              b_write = 1'b1;
              halt_fault = 1'b1;
              st_new.code = b_ret_q.code;
            end
            if (linked_q[b_ret_q.slot]) begin
              set_first = 1'b1;
              set_first_slot = next_rdata;
            end else begin
              clear_nonempty = 1'b1;
            end
          end
        end

        default: begin
          if (restart_q[b_qid_q] && !nonempty_q[b_qid_q] && !fetching_q[b_qid_q]) begin
            b_write = 1'b1;
            st_new.fetch = st.head;
            st_new.code = ST_OK;
          end
        end
      endcase
    end
  end

  // Update the per-queue flops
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
      if (bell_apply) begin
        tail_valid_q[bell_qid] <= 1'b1;
        pending_q[bell_qid] <= 1'b1;
      end

      if (b_write) valid_q[b_qid_q] <= 1'b1;

      if (b_valid_q) begin
        unique case (b_op_q)
          OP_REG: begin
            if (reg_q.write && reg_word[1:0] == 2'd2) begin
              enable_q[b_qid_q] <= b_merged[QcEnableBit];
              log2_q[b_qid_q] <= b_merged[QcLog2SizeLsb +: 4];
              if (reg_q.wstrb[2] && reg_q.wdata[QcRestartBit] && halted_q[b_qid_q]) begin
                restart_q[b_qid_q] <= 1'b1;
              end

              // Start both rings over on a rising enable
              if (enable_rise) begin
                tail_valid_q[b_qid_q] <= 1'b0;
                pending_q[b_qid_q] <= 1'b0;
                halted_q[b_qid_q] <= size_fault;
                stopped_q[b_qid_q] <= 1'b0;
                restart_q[b_qid_q] <= 1'b0;
                bme_halt_q[b_qid_q] <= 1'b0;
                bme_fault_q[b_qid_q] <= 1'b0;
              end
            end
          end
          OP_FETCH: begin
            if (fetch_count != '0) fetching_q[b_qid_q] <= 1'b1;
            if (RingIndexW'(fetch_count) == fetch_ahead && !(bell_q && bell_qid_q == b_qid_q)
                && !(bell_apply && bell_qid == b_qid_q)) begin
              pending_q[b_qid_q] <= 1'b0;
            end
          end
          OP_LINK: begin
            fetching_q[b_qid_q] <= 1'b0;
            if (b_link_q.has_slot) nonempty_q[b_qid_q] <= 1'b1;
            if (b_link_q.stop) stopped_q[b_qid_q] <= 1'b1;
          end
          OP_RET: begin
            if (halt_fault) halted_q[b_qid_q] <= 1'b1;
            if (clear_nonempty) nonempty_q[b_qid_q] <= 1'b0;
          end
          default: begin
            if (b_write) begin
              halted_q[b_qid_q] <= 1'b0;
              stopped_q[b_qid_q] <= 1'b0;
              restart_q[b_qid_q] <= 1'b0;
              bme_halt_q[b_qid_q] <= 1'b0;
              pending_q[b_qid_q] <= 1'b1;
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
      if (bme_emit) bme_fault_q[bme_qid] <= 1'b0;

      // Scrub every queue of a function at once
      for (int f = 0; f < NumFunc; f++) begin
        if (func_scrub_i[f]) begin
          bme_halt_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          bme_fault_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          valid_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          tail_valid_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          enable_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          halted_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          stopped_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          pending_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          fetching_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          nonempty_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          restart_q[f*QueuesPerFunc +: QueuesPerFunc] <= '0;
          log2_q[f*QueuesPerFunc +: QueuesPerFunc] <= {QueuesPerFunc{4'(MinRingLog2)}};
        end
      end
    end
  end

  // Update the slot list flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      linked_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        first_q[alloc_slot_i] <= 1'b0;
        linked_q[alloc_slot_i] <= 1'b0;
      end
      if (chain_valid_i) linked_q[chain_prev_i] <= 1'b1;
      if (b_valid_q && b_op_q == OP_RET && b_ret_q.kind == RO_POP) begin
        first_q[b_ret_q.slot] <= 1'b0;
        linked_q[b_ret_q.slot] <= 1'b0;
      end
      if (set_linked) linked_q[set_linked_slot] <= 1'b1;
      if (set_first) first_q[set_first_slot] <= 1'b1;
    end
  end

  // Report results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_op_valid_o <= 1'b0;
      fetch_op_o <= '0;
      fault_valid_o <= '0;
      fault_o <= '0;
    end else begin
      fetch_op_valid_o <= b_valid_q && b_op_q == OP_FETCH && fetch_count != '0;
      fetch_op_o <= '{func: qid_func(b_qid_q), qid: b_qid_q, base: st.desc_base,
                      index: st.fetch, count: fetch_count};
      fault_valid_o[0] <= bell_fault || size_fault;
      fault_o[0] <= '{func: qid_func(bell_fault ? bell_qid : b_qid_q),
                      qnum: qid_queue(bell_fault ? bell_qid : b_qid_q),
                      kind: bell_fault ? FK_DOORBELL : FK_DESC,
                      addr: bell_fault ? {32'b0, reg_q.wdata[31:0]} : 64'b0};
      fault_valid_o[1] <= halt_fault || bme_emit;
      fault_o[1] <= '{func: qid_func(halt_fault ? b_qid_q : bme_qid),
                      qnum: qid_queue(halt_fault ? b_qid_q : bme_qid), kind: FK_QUEUE_HALT,
                      addr: halt_fault ? {48'b0, st.head} : 64'b0};
    end
  end

  assign link_done_o = b_valid_q && b_op_q == OP_LINK;
  assign ret_done_o = b_valid_q && b_op_q == OP_RET;
  assign ret_rsp_o = '{cpl_base: st.cpl_base, head: st.head, phase: st.phase, vector: st.vector};
  assign free_valid_o = b_valid_q && b_op_q == OP_RET && b_ret_q.kind == RO_POP;
  assign free_slot_o = b_ret_q.slot;
  assign free_func_o = qid_func(b_qid_q);
  assign first_o = first_q;
  assign first_set_o = set_first;
  assign halted_o = halted_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(StateNextWriteOne, !(chain_valid_i && set_linked))
  `BSP_ASSERT(StateOneOpInFlight, b_valid_q |-> !a_fire)
  `BSP_ASSERT(StateAckWithValid, reg_ack_o |-> reg_valid_i)
  `BSP_ASSERT(StatePopIsFirst, free_valid_o |-> first_q[free_slot_o])
  `BSP_ASSERT(StateFetchOnlyWhenIdle,
              b_valid_q && b_op_q == OP_FETCH && fetch_count != '0 |-> !fetching_q[b_qid_q])
  `BSP_ASSERT(StateRetValidHold, ret_valid_i && !ret_ready_o |=> ret_valid_i && $stable(ret_i))
  `BSP_ASSERT(StateLinkValidHold, link_valid_i && !link_ready_o |=> link_valid_i && $stable(link_i))
`endif

endmodule
