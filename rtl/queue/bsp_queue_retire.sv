// Retirement and completion records

`include "bsp_assert.svh"

module bsp_queue_retire
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Function and queue state
    input func_mask_t                 func_teardown_i,
    input func_mask_t                 epoch_i,
    input logic        [NumQueue-1:0] halted_i,
    input logic        [ NumSlot-1:0] first_i,
    input logic        [ NumSlot-1:0] done_i,
    input status_e     [ NumSlot-1:0] status_i,
    input logic                       slot_write_valid_i,
    // Each user keeps only its own fields of a slot write
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_write_t                slot_write_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       free_valid_i,
    input slot_t                      free_slot_i,
    input logic        [ NumSlot-1:0] closing_i,

    // Queue engine
    output logic     ret_valid_o,
    input  logic     ret_ready_i,
    output ret_op_t  ret_o,
    input  logic     ret_done_i,
    input  ret_rsp_t ret_rsp_i,

    // Translation
    output logic      xreq_valid_o,
    input  logic      xreq_ready_i,
    output xlat_req_t xreq_o,
    input  logic      xrsp_valid_i,
    input  xlat_rsp_t xrsp_i,

    // Records to RQ
    output logic     rec_hdr_valid_o,
    input  logic     rec_hdr_ready_i,
    output rq_hdr_t  rec_hdr_o,
    input  logic     rec_drop_i,
    output logic     rec_data_valid_o,
    input  logic     rec_data_ready_i,
    output rq_beat_t rec_data_o,

    // Interrupt events
    output logic        msix_valid_o,
    input  logic        msix_ready_i,
    output msix_event_t msix_o,

    // Holdings
    output logic       [NumSlot-1:0] started_o,
    output func_mask_t               busy_o,
    output func_mask_t               old_busy_o
);

  localparam int unsigned RetireEntryW = $bits(retire_entry_t);
  localparam int unsigned GroupW = (NumSlot < 64) ? NumSlot : 64;
  localparam int unsigned NumGroup = NumSlot / GroupW;
  localparam int unsigned GroupIdxW = $clog2(GroupW);
  localparam int unsigned GroupSelW = (NumGroup > 1) ? $clog2(NumGroup) : 1;
  localparam int unsigned PopW = $bits(qid_t) + $bits(slot_t) + 2 + $bits(status_e);
  localparam int unsigned BeatW = $bits(rq_beat_t);
  localparam int unsigned CountW = $clog2(RecordEntries + 1);

  typedef enum logic [2:0] {
    R_IDLE,
    R_DECIDE,
    R_OP,
    R_WAIT
  } retire_state_e;

  typedef enum logic [2:0] {
    RE_IDLE,
    RE_ADDR,
    RE_XLAT,
    RE_XWAIT,
    RE_SEND,
    RE_FAIL
  } record_state_e;

  typedef logic [RecordIdW-1:0] record_id_t;

  typedef struct packed {
    qid_t qid;
    slot_t slot;
    logic advance;
    logic halt;
    status_e code;
  } pop_t;

  // Candidate pick
  logic [NumSlot-1:0] started_q, candidate;
  logic [NumGroup-1:0] group_any_q;
  logic [NumGroup-1:0][GroupIdxW-1:0] group_first_q, group_first_d, slot_pointer_q;
  logic [NumGroup-1:0] group_any_d;
  logic [GroupSelW-1:0] group_pointer_q, group_sel;
  logic group_valid;
  slot_t pick_slot;

  // Retire sequence
  retire_state_e state_q;
  slot_t cur_slot_q;
  ret_op_t op_q;
  retire_entry_t entry;
  logic [RetireEntryW-1:0] entry_rdata;
  retire_entry_t entry_q;
  status_e status_q;
  logic start, give_up, record_room;
  logic [CountW-1:0] func_records, active_records;

  // Engine channel
  logic ret_valid_q, ret_owner_fsm_q, fsm_load, pop_load;
  ret_op_t ret_q;

  // Record table
  record_state_e [RecordEntries-1:0] rec_state_q;
  func_t [RecordEntries-1:0] rec_func_q;
  qid_t [RecordEntries-1:0] rec_qid_q;
  slot_t [RecordEntries-1:0] rec_slot_q;
  record_t [RecordEntries-1:0] rec_q;
  logic [RecordEntries-1:0] rec_irq_q;
  logic [RecordEntries-1:0][MsixVecW-1:0] rec_vector_q;
  logic [RecordEntries-1:0][63:0] rec_iova_q, rec_pa_q;
  logic [RecordEntries-1:0] rec_epoch_q, rec_write_q;
  func_t [RecordEntries-1:0] rec_xfunc_q;
  logic [RecordEntries-1:0] idle_vec, xlat_vec, fail_vec;
  record_id_t idle_id, xlat_id, fail_id, rsp_id;
  logic alloc, xreq_load, xreq_valid_q;
  xlat_req_t xreq_q;
  logic [63:0] rsp_pa;

  // Address pipeline
  logic addr_valid_q;
  record_id_t addr_id_q;
  logic [24:0] addr_low_q;
  logic [31:0] addr_high_q;
  logic [3:0] addr_index_q;

  // Send
  logic send_valid, send_pop, send_drop, hdr_take, presenting_q;
  record_id_t send_id;
  logic data_room, msix_room, pop_room, pop_valid, pop_push, pop_pop, fail_push;
  pop_t pop_in, pop_out;
  logic [CountW-1:0] pop_count;
  rq_beat_t beat;
  logic [3:0] lane;
  msix_event_t msix_in;

  function automatic record_id_t lowest(logic [RecordEntries-1:0] vec);
    record_id_t result;
    result = '0;
    for (int i = RecordEntries - 1; i >= 0; i--) begin
      if (vec[i]) result = record_id_t'(i);
    end
    return result;
  endfunction

  // Summarize retirable slots per group, round-robin inside each group
  assign candidate = done_i & first_i & ~started_q & ~closing_i;

  for (genvar g = 0; g < NumGroup; g++) begin : g_group
    bsp_rr_arb #(
        .NumReq(GroupW)
    ) u_rr (
        .clk_i,
        .rst_ni,
        .req_i  (candidate[g*GroupW+:GroupW]),
        .ptr_i  (slot_pointer_q[g]),
        .valid_o(group_any_d[g]),
        .grant_o(),
        .index_o(group_first_d[g])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q <= '0;
      group_first_q <= '0;
      slot_pointer_q <= '0;
    end else begin
      group_any_q   <= group_any_d;
      group_first_q <= group_first_d;
      if (start) slot_pointer_q[group_sel] <= group_first_q[group_sel] + 1'b1;
    end
  end

  bsp_rr_arb #(
      .NumReq(NumGroup)
  ) u_group_rr (
      .clk_i,
      .rst_ni,
      .req_i  (group_any_q),
      .ptr_i  (group_pointer_q),
      .valid_o(group_valid),
      .grant_o(),
      .index_o(group_sel)
  );

  assign pick_slot = slot_t'(group_sel * GroupW) + slot_t'(group_first_q[group_sel]);
  assign start = state_q == R_IDLE && group_valid && candidate[pick_slot];

  // Read what the record needs
  bsp_ram_1r1w #(
      .Width(RetireEntryW),
      .Depth(NumSlot)
  ) u_retire_ram (
      .clk_i,
      .rd_en_i  (start),
      .rd_addr_i(pick_slot),
      .rd_data_o(entry_rdata),
      .wr_en_i  (slot_write_valid_i),
      .wr_addr_i(slot_write_i.slot),
      .wr_data_i({slot_write_i.qid, slot_write_i.index, slot_write_i.irq, slot_write_i.cookie})
  );

  assign entry = retire_entry_t'(entry_rdata);

  // Limit records per function and keep room for their pops
  always_comb begin
    func_records   = '0;
    active_records = '0;
    for (int i = 0; i < RecordEntries; i++) begin
      if (rec_state_q[i] != RE_IDLE) begin
        active_records = active_records + 1'b1;
        if (rec_func_q[i] == qid_func(entry.qid)) func_records = func_records + 1'b1;
      end
    end
    record_room = |idle_vec && func_records < CountW'(RecordMaxPerFunc)
                  && 32'(active_records) + 32'(pop_count) < RecordEntries - 1;
  end

  assign give_up = state_q == R_DECIDE && !halted_i[entry.qid] && !func_teardown_i[qid_func(
      entry.qid
  )] && !record_room;

  // Step the retire sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= R_IDLE;
      cur_slot_q <= '0;
      op_q <= '0;
      entry_q <= '0;
      status_q <= ST_OK;
      group_pointer_q <= '0;
    end else begin
      unique case (state_q)
        R_IDLE: begin
          if (start) begin
            cur_slot_q <= pick_slot;
            group_pointer_q <= group_sel + 1'b1;
            state_q <= R_DECIDE;
          end
        end
        R_DECIDE: begin
          entry_q <= entry;
          status_q <= status_i[cur_slot_q];
          op_q <= '{
              kind: RO_POP,
              qid: entry.qid,
              slot: cur_slot_q,
              advance: 1'b0,
              halt: 1'b0,
              code: status_i[cur_slot_q]
          };
          if (halted_i[entry.qid] || func_teardown_i[qid_func(entry.qid)]) begin
            state_q <= R_OP;
          end else if (record_room) begin
            op_q.kind <= RO_RETIRE;
            state_q   <= R_OP;
          end else begin
            state_q <= R_IDLE;
          end
        end
        R_OP: begin
          if (fsm_load) state_q <= R_WAIT;
        end
        default: begin
          if (ret_done_i && ret_owner_fsm_q) state_q <= R_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      if (start) started_q[pick_slot] <= 1'b1;
      if (give_up) started_q[cur_slot_q] <= 1'b0;
      if (free_valid_i) started_q[free_slot_i] <= 1'b0;
    end
  end

  // Share the engine channel between the sequence and record pops
  assign fsm_load = state_q == R_OP && !ret_valid_q;
  assign pop_load = !fsm_load && pop_valid && !ret_valid_q;
  assign pop_pop  = pop_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      ret_q <= '0;
      ret_owner_fsm_q <= 1'b0;
    end else begin
      if (fsm_load) begin
        ret_valid_q <= 1'b1;
        ret_q <= op_q;
        ret_owner_fsm_q <= 1'b1;
      end else if (pop_load) begin
        ret_valid_q <= 1'b1;
        ret_q <= '{
            kind: RO_POP,
            qid: pop_out.qid,
            slot: pop_out.slot,
            advance: pop_out.advance,
            halt: pop_out.halt,
            code: pop_out.code
        };
        ret_owner_fsm_q <= 1'b0;
      end else if (ret_ready_i) begin
        ret_valid_q <= 1'b0;
      end
    end
  end

  assign ret_valid_o = ret_valid_q;
  assign ret_o = ret_q;

  // Allocate a record once the queue state answers
  assign alloc = state_q == R_WAIT && ret_done_i && ret_owner_fsm_q && ret_q.kind == RO_RETIRE;

  always_comb begin
    for (int i = 0; i < RecordEntries; i++) begin
      idle_vec[i] = rec_state_q[i] == RE_IDLE;
      xlat_vec[i] = rec_state_q[i] == RE_XLAT && !func_teardown_i[rec_func_q[i]];
      fail_vec[i] = rec_state_q[i] == RE_FAIL;
    end
    idle_id = lowest(idle_vec);
    xlat_id = lowest(xlat_vec);
    fail_id = lowest(fail_vec);
  end

  // Add the ring offset in two steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= 1'b0;
      addr_id_q <= '0;
      addr_low_q <= '0;
      addr_high_q <= '0;
      addr_index_q <= '0;
    end else begin
      addr_valid_q <= alloc;
      if (alloc) begin
        addr_id_q <= idle_id;
        addr_low_q <= {1'b0, ret_rsp_i.cpl_base[23:0]} + 25'(ret_rsp_i.head[15:4]);
        addr_high_q <= ret_rsp_i.cpl_base[55:24];
        addr_index_q <= ret_rsp_i.head[3:0];
      end
    end
  end

  // Translate the record address
  assign xreq_load = |xlat_vec && (!xreq_valid_q || xreq_ready_i);
  assign rsp_id = record_id_t'(xrsp_i.id);

  always_comb begin
    unique case (xrsp_i.leaf.size)
      LEAF_4K: rsp_pa = {xrsp_i.leaf.pa_page, rec_iova_q[rsp_id][11:0]};
      LEAF_2M: rsp_pa = {xrsp_i.leaf.pa_page[63:21], rec_iova_q[rsp_id][20:0]};
      LEAF_1G: rsp_pa = {xrsp_i.leaf.pa_page[63:30], rec_iova_q[rsp_id][29:0]};
      default: rsp_pa = rec_iova_q[rsp_id];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xreq_valid_q <= 1'b0;
      xreq_q <= '0;
    end else if (xreq_load) begin
      xreq_valid_q <= 1'b1;
      xreq_q <= '{
          func: rec_func_q[xlat_id],
          qnum: qid_queue(rec_qid_q[xlat_id]),
          iova: rec_iova_q[xlat_id],
          write: 1'b1,
          id: {1'b1, (XlatIdW - 1)'(xlat_id)}
      };
    end else if (xreq_ready_i) begin
      xreq_valid_q <= 1'b0;
    end
  end

  assign xreq_valid_o = xreq_valid_q;
  assign xreq_o = xreq_q;

  // Step the record table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_state_q <= '{default: RE_IDLE};
      rec_func_q <= '0;
      rec_qid_q <= '0;
      rec_slot_q <= '0;
      rec_q <= '0;
      rec_irq_q <= '0;
      rec_vector_q <= '0;
      rec_iova_q <= '0;
      rec_pa_q <= '0;
      rec_epoch_q <= '0;
      rec_write_q <= '0;
      rec_xfunc_q <= '0;
    end else begin
      if (alloc) begin
        rec_state_q[idle_id] <= RE_ADDR;
        rec_func_q[idle_id] <= qid_func(entry_q.qid);
        rec_qid_q[idle_id] <= entry_q.qid;
        rec_slot_q[idle_id] <= cur_slot_q;
        rec_q[idle_id] <= '{
            reserved: '0,
            flags_rsvd: '0,
            phase: ret_rsp_i.phase,
            status: status_q,
            index: ret_rsp_i.head,
            cookie: entry_q.cookie
        };
        rec_irq_q[idle_id] <= entry_q.irq;
        rec_vector_q[idle_id] <= ret_rsp_i.vector;
      end

      if (addr_valid_q) begin
        rec_state_q[addr_id_q] <= RE_XLAT;
        rec_iova_q[addr_id_q] <= {
          addr_high_q + 32'(addr_low_q[24]), addr_low_q[23:0], addr_index_q, 4'b0
        };
      end

      if (xreq_load) rec_state_q[xlat_id] <= RE_XWAIT;

      if (xrsp_valid_i) begin
        if (xrsp_i.retry) begin
          rec_state_q[rsp_id] <= RE_XLAT;
        end else if (xrsp_i.fault != XF_NONE || !xrsp_i.leaf.write
                     || xrsp_i.leaf.func != rec_func_q[rsp_id]) begin
          rec_state_q[rsp_id] <= RE_FAIL;
        end else begin
          rec_state_q[rsp_id] <= RE_SEND;
          rec_pa_q[rsp_id] <= rsp_pa;
          rec_epoch_q[rsp_id] <= xrsp_i.leaf.epoch;
          rec_write_q[rsp_id] <= xrsp_i.leaf.write;
          rec_xfunc_q[rsp_id] <= xrsp_i.leaf.func;
        end
      end

      // Drop a record of a function in teardown before its lookup, which would only be retried
      for (int i = 0; i < RecordEntries; i++) begin
        if (rec_state_q[i] == RE_XLAT && func_teardown_i[rec_func_q[i]]) begin
          rec_state_q[i] <= RE_FAIL;
        end
      end

      if (send_pop) rec_state_q[send_id] <= RE_IDLE;
      if (fail_push) rec_state_q[fail_id] <= RE_IDLE;
    end
  end

  // Send records in the order their translations arrived
  bsp_fifo #(
      .Width(RecordIdW),
      .Depth(RecordEntries)
  ) u_send_fifo (
      .clk_i,
      .rst_ni,
      .clear_i(1'b0),
      .in_valid_i (xrsp_valid_i && rec_state_q[rsp_id] == RE_XWAIT && !xrsp_i.retry
                 && xrsp_i.fault == XF_NONE && xrsp_i.leaf.write
                 && xrsp_i.leaf.func == rec_func_q[rsp_id]),
      .in_ready_o(),
      .in_data_i(rsp_id),
      .out_valid_o(send_valid),
      .out_ready_i(send_pop),
      .out_data_o(send_id),
      .count_o()
  );

  // Drop a record of a function in teardown before it is offered
  assign send_drop = send_valid && !presenting_q && func_teardown_i[rec_func_q[send_id]] && pop_room;
  assign rec_hdr_valid_o = send_valid && (presenting_q || (!func_teardown_i[rec_func_q[send_id]]
                           && data_room && msix_room && pop_room));
  assign hdr_take = rec_hdr_valid_o && rec_hdr_ready_i;
  assign send_pop = hdr_take || send_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) presenting_q <= 1'b0;
    else presenting_q <= rec_hdr_valid_o && !rec_hdr_ready_i;
  end

  assign rec_hdr_o = '{
          hdr: mem_hdr(rec_pa_q[send_id], 13'd16, 1'b1, 8'h00),
          func: rec_func_q[send_id],
          qnum: qid_queue(rec_qid_q[send_id]),
          translated: 1'b1,
          xfunc: rec_xfunc_q[send_id],
          perm_ok: rec_write_q[send_id],
          epoch: rec_epoch_q[send_id],
          beats: BeatCountW'(1)
      };

  // Place the record on its lanes
  assign lane = rec_pa_q[send_id][5:2];
  always_comb begin
    beat.data  = data_t'(rec_q[send_id]) << (32 * lane);
    beat.dw_en = lanes_t'(4'hf) << lane;
    beat.last  = 1'b1;
  end

  bsp_fifo #(
      .Width(BeatW),
      .Depth(2)
  ) u_data_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (hdr_take && !rec_drop_i),
      .in_ready_o (data_room),
      .in_data_i  (beat),
      .out_valid_o(rec_data_valid_o),
      .out_ready_i(rec_data_ready_i),
      .out_data_o (rec_data_o),
      .count_o    ()
  );

  assign msix_in = '{func: rec_func_q[send_id], vector: rec_vector_q[send_id]};

  bsp_fifo #(
      .Width($bits(msix_event_t)),
      .Depth(4)
  ) u_msix_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (hdr_take && !rec_drop_i && rec_irq_q[send_id]),
      .in_ready_o (msix_room),
      .in_data_i  (msix_in),
      .out_valid_o(msix_valid_o),
      .out_ready_i(msix_ready_i),
      .out_data_o (msix_o),
      .count_o    ()
  );

  // Queue the pops. A record on the host moves the head, and a lost one halts the queue.
  assign fail_push = |fail_vec && !send_pop && pop_room;
  assign pop_push  = send_pop || fail_push;
  always_comb begin
    if (hdr_take && !rec_drop_i) begin
      pop_in = '{
          qid: rec_qid_q[send_id],
          slot: rec_slot_q[send_id],
          advance: 1'b1,
          halt: rec_q[send_id].status != ST_OK,
          code: status_e'(rec_q[send_id].status)
      };
    end else if (hdr_take) begin
      pop_in = '{
          qid: rec_qid_q[send_id],
          slot: rec_slot_q[send_id],
          advance: 1'b0,
          halt: 1'b1,
          code: ST_GATE_DROP
      };
    end else if (send_drop) begin
      pop_in = '{
          qid: rec_qid_q[send_id],
          slot: rec_slot_q[send_id],
          advance: 1'b0,
          halt: 1'b0,
          code: ST_OK
      };
    end else if (func_teardown_i[rec_func_q[fail_id]]) begin
      pop_in = '{
          qid: rec_qid_q[fail_id],
          slot: rec_slot_q[fail_id],
          advance: 1'b0,
          halt: 1'b0,
          code: ST_OK
      };
    end else begin
      pop_in = '{
          qid: rec_qid_q[fail_id],
          slot: rec_slot_q[fail_id],
          advance: 1'b0,
          halt: 1'b1,
          code: ST_XLAT_FAULT
      };
    end
  end

  bsp_fifo #(
      .Width(PopW),
      .Depth(RecordEntries)
  ) u_pop_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (pop_push),
      .in_ready_o (pop_room),
      .in_data_i  (pop_in),
      .out_valid_o(pop_valid),
      .out_ready_i(pop_pop),
      .out_data_o (pop_out),
      .count_o    (pop_count)
  );

  // Report holdings per function, without a register so the barrier never sees one late
  always_comb begin
    busy_o = '0;
    old_busy_o = '0;
    for (int i = 0; i < RecordEntries; i++) begin
      if (rec_state_q[i] != RE_IDLE) busy_o[rec_func_q[i]] = 1'b1;
      if (rec_state_q[i] == RE_SEND && rec_epoch_q[i] != epoch_i[rec_func_q[i]]) begin
        old_busy_o[rec_func_q[i]] = 1'b1;
      end
    end
  end

  assign started_o = started_q;

`ifndef SYNTHESIS
  `BSP_ASSERT_STABLE(RetireHdrStable, rec_hdr_valid_o, rec_hdr_ready_i, rec_hdr_o)
  `BSP_ASSERT_STABLE(RetireDataStable, rec_data_valid_o, rec_data_ready_i, rec_data_o)
  `BSP_ASSERT_STABLE(RetireMsixStable, msix_valid_o, msix_ready_i, msix_o)
  `BSP_ASSERT_STABLE(RetireXreqStable, xreq_valid_o, xreq_ready_i, xreq_o)
  `BSP_ASSERT_STABLE(RetireOpStable, ret_valid_o, ret_ready_i, ret_o)
  `BSP_ASSERT(RetireDropWithTake, rec_drop_i |-> hdr_take)
  `BSP_ASSERT(RetireRspWaiting, xrsp_valid_i |-> rec_state_q[rsp_id] == RE_XWAIT)
  `BSP_ASSERT(RetireAllocIdle, alloc |-> |idle_vec)
  `BSP_ASSERT(RetireInOrder, alloc |-> ret_rsp_i.head == entry_q.index)
  `BSP_ASSERT(RetireStartFirst, start |-> first_i[pick_slot] && done_i[pick_slot])
  `BSP_ASSERT(RetirePopRoom, pop_push |-> pop_room)
`endif

endmodule
