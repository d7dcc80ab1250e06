// Descriptor contexts of one direction

`include "bsp_assert.svh"

module bsp_sched_ctx
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
#(
    parameter bit D2h = 1'b0,
    parameter int unsigned OutDepth = 8,
    parameter int unsigned XlatDepth = 4,
    parameter int unsigned IssuedDepth = 4,
    parameter int unsigned FaultDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input func_mask_t               teardown_i,
    input func_mask_t               scrub_i,
    input func_mask_t               epoch_i,
    input func_sb_t   [NumFunc-1:0] func_sb_i,

    // Failed requests of this direction, failed reads by queue, and halted queues
    input logic                   fail_valid_i,
    input slot_t                  fail_slot_i,
    input logic                   read_fail_valid_i,
    input qid_t                   read_fail_queue_i,
    input status_e                read_fail_status_i,
    input logic    [NumQueue-1:0] halted_i,

    // Work accepted for this direction
    input  logic       work_valid_i,
    input  work_t      work_i,
    output func_mask_t stage_free_o,

    // Translation
    output logic      xlat_valid_o,
    input  logic      xlat_ready_i,
    output xlat_req_t xlat_o,
    input  logic      xlat_rsp_valid_i,
    input  xlat_rsp_t xlat_rsp_i,

    // Picks
    input  logic                                    pick_valid_i,
    input  func_t                                   pick_func_i,
    output logic                                    accept_o,
    output logic                                    issue_busy_o,
    output func_mask_t                              has_work_o,
    output func_mask_t                              ready_o,
    output logic       [NumFunc-1:0][  ReqLenW-1:0] len_o,
    output logic       [NumFunc-1:0][ReqLinesW-1:0] lines_o,

    // Requests
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output sched_req_t req_o,

    // End of descriptor, written directly for writes only
    output logic    issued_valid_o,
    input  logic    issued_ready_i,
    output issued_t issued_o,

    output logic   fault_valid_o,
    input  logic   fault_ready_i,
    output fault_t fault_o,

    output func_mask_t old_busy_o,
    output func_mask_t busy_o
);

  // Context state
  func_mask_t active_q, staged_q, sel_q, len_valid_q, leaf_valid_q, leaf_epoch_q;
  func_mask_t pending_q, fault_q, busy_q;
  logic [NumFunc-1:0][CtxOffsetW-1:0] offset_q;
  logic [NumFunc-1:0][ReqCountW-1:0] count_q;
  logic [NumFunc-1:0][ReqLenW-1:0] len_q;
  logic [NumFunc-1:0][ReqLinesW-1:0] lines_q;

  // Lookup generation of each context, and answers still owed to a dropped request
  func_mask_t gen_q, owed_now;
  logic [NumFunc-1:0][1:0] owed_q;

  // Descriptors held in each half, whether they must stop, and the status their end carries
  queue_t [NumFunc-1:0][1:0] half_qnum_q;
  logic [NumFunc-1:0][1:0] half_stop_q;
  status_e [NumFunc-1:0][1:0] half_status_q;
  logic fail_valid_q;
  qid_t fail_qid, work_qid;
  logic [NumQueue-1:0] failed_q, notice;
  logic [NumFunc-1:0][1:0] slot_hit, read_hit;
  logic work_notice;
  func_mask_t stop;

  // Launch
  func_mask_t leaf_ok, fault_cand, discard_cand, prep_cand, other_cand;
  logic other_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index is enough here
  func_mask_t other_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  func_t other_func;
  func_t other_ptr_q;
  logic launch;
  ctx_op_e launch_op;
  func_t launch_func;
  logic out_ok, xlat_ok, issued_ok, fault_ok, end_ok;

  // RAM ports
  logic desc_wr;
  logic [FuncW:0] desc_wr_addr, desc_rd_addr;
  ctx_desc_t desc_rdata;
  logic leaf_wr;
  xlat_leaf_t leaf_rdata;

  // Translation answer
  func_t rsp_func;
  logic rsp_gen, rsp_owed, rsp_hit;

  // Passes in flight and their writeback
  logic [CtxNumStage-1:0] stage_valid;
  ctx_op_e [CtxNumStage-1:0] stage_op;
  func_t [CtxNumStage-1:0] stage_func;
  logic [CtxNumStage-1:0] stage_epoch;
  logic wb_valid, wb_live, wb_finish, wb_crossing;
  ctx_op_e wb_op;
  func_t wb_func;
  logic [CtxOffsetW-1:0] wb_offset;
  logic [ReqCountW-1:0] wb_count;
  req_len_t wb_first_len, wb_next_len;
  logic [ReqLinesW-1:0] wb_first_lines, wb_next_lines;

  // Records toward the queues
  logic out_push, xlat_push, issued_push, fault_push;
  sched_req_t out_entry;
  xlat_req_t xlat_entry;
  issued_t issued_entry;
  fault_t fault_entry;
  func_mask_t queued, queued_old;

  // Work arrives already sorted by direction
  func_t work_func;
  assign work_func = work_i.func;
  assign work_qid  = qid(work_i.func, work_i.qnum);
  /* verilator lint_off UNUSEDSIGNAL */
  dir_e work_dir;
  assign work_dir = work_i.dir;
  /* verilator lint_on UNUSEDSIGNAL */

  assign end_ok   = D2h ? issued_ok : out_ok;
  assign accept_o = out_ok && issued_ok;

  // Stop the active descriptor once a request of it failed or its queue halted
  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      stop[f] = active_q[f] && half_stop_q[f][sel_q[f]];
    end
  end

  // Find contexts that need a non-issue pass
  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      leaf_ok[f] = leaf_valid_q[f] && (leaf_epoch_q[f] == epoch_i[f]);
      fault_cand[f] = active_q[f] && fault_q[f] && !busy_q[f];
      discard_cand[f] = (teardown_i[f] || stop[f]) && active_q[f] && !busy_q[f] && !fault_q[f];
      prep_cand[f] = active_q[f] && !teardown_i[f] && !stop[f] && !busy_q[f] && !pending_q[f]
                     && !owed_now[f] && !fault_q[f] && (!len_valid_q[f] || !leaf_ok[f]);
    end
    other_cand = (fault_cand & {NumFunc{fault_ok && end_ok}})
                 | (discard_cand & {NumFunc{end_ok}})
                 | (prep_cand & {NumFunc{xlat_ok}});
  end

  bsp_rr_arb #(
      .NumReq(NumFunc)
  ) u_other_rr (
      .clk_i,
      .rst_ni,
      .req_i  (other_cand),
      .ptr_i  (other_ptr_q),
      .valid_o(other_any),
      .grant_o(other_onehot),
      .index_o(other_func)
  );

  // Give the slot to a pick, else to another pass
  always_comb begin
    launch = 1'b0;
    launch_op = OP_ISSUE;
    launch_func = pick_func_i;
    if (pick_valid_i) begin
      launch = 1'b1;
    end else if (other_any) begin
      launch = 1'b1;
      launch_func = other_func;
      if (fault_cand[other_func]) launch_op = OP_FAULT;
      else if (discard_cand[other_func]) launch_op = OP_DISCARD;
      else launch_op = OP_PREP;
    end
  end

  always_comb begin
    issue_busy_o = pick_valid_i;
    for (int unsigned s = 0; s < CtxNumStage; s++) begin
      if (stage_valid[s] && stage_op[s] == OP_ISSUE) issue_busy_o = 1'b1;
    end
  end

  // Write arriving work into the staged half, or the active half when idle
  assign desc_wr = work_valid_i;
  assign desc_wr_addr = {work_func, active_q[work_func] ? !sel_q[work_func] : sel_q[work_func]};
  assign desc_rd_addr = {launch_func, sel_q[launch_func]};

  bsp_ram_1r1w #(
      .Width($bits(ctx_desc_t)),
      .Depth(2 * NumFunc)
  ) u_desc_ram (
      .clk_i,
      .rd_en_i(launch),
      .rd_addr_i(desc_rd_addr),
      .rd_data_o(desc_rdata),
      .wr_en_i(desc_wr),
      .wr_addr_i(desc_wr_addr),
      .wr_data_i(ctx_desc_t'({
        work_i.qnum, work_i.slot, work_i.host_iova, work_i.dev_off, work_i.length
      }))
  );

  // Hold the leaf of each context, and drop answers owed to requests given up
  assign rsp_func = func_t'(xlat_rsp_i.id);
  assign rsp_gen = xlat_rsp_i.id[FuncW+1];
  assign rsp_owed = owed_q[rsp_func][rsp_gen];
  assign rsp_hit = xlat_rsp_valid_i && !rsp_owed;
  assign leaf_wr = rsp_hit && !xlat_rsp_i.retry && (xlat_rsp_i.fault == XF_NONE);

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) owed_now[f] = owed_q[f][gen_q[f]];
  end

  bsp_ram_1r1w #(
      .Width($bits(xlat_leaf_t)),
      .Depth(NumFunc)
  ) u_leaf_ram (
      .clk_i,
      .rd_en_i  (launch && leaf_valid_q[launch_func]),
      .rd_addr_i(launch_func),
      .rd_data_o(leaf_rdata),
      .wr_en_i  (leaf_wr),
      .wr_addr_i(rsp_func),
      .wr_data_i(xlat_rsp_i.leaf)
  );

  // Run the pass
  bsp_sched_ctx_pass #(
      .D2h(D2h)
  ) u_pass (
      .clk_i,
      .rst_ni,
      .scrub_i,
      .func_sb_i,
      .launch_i        (launch),
      .launch_op_i     (launch_op),
      .launch_func_i   (launch_func),
      .launch_epoch_i  (leaf_epoch_q[launch_func]),
      .launch_offset_i (offset_q[launch_func]),
      .launch_count_i  (count_q[launch_func]),
      .launch_len_i    (len_q[launch_func]),
      .launch_lines_i  (lines_q[launch_func]),
      .launch_status_i (half_status_q[launch_func][sel_q[launch_func]]),
      .desc_i          (desc_rdata),
      .leaf_i          (leaf_rdata),
      .leaf_ok_i       (leaf_ok),
      .pending_i       (pending_q),
      .gen_i           (gen_q),
      .stage_valid_o   (stage_valid),
      .stage_op_o      (stage_op),
      .stage_func_o    (stage_func),
      .stage_epoch_o   (stage_epoch),
      .wb_valid_o      (wb_valid),
      .wb_live_o       (wb_live),
      .wb_finish_o     (wb_finish),
      .wb_op_o         (wb_op),
      .wb_func_o       (wb_func),
      .wb_offset_o     (wb_offset),
      .wb_count_o      (wb_count),
      .wb_first_len_o  (wb_first_len),
      .wb_first_lines_o(wb_first_lines),
      .wb_next_len_o   (wb_next_len),
      .wb_next_lines_o (wb_next_lines),
      .wb_crossing_o   (wb_crossing),
      .out_push_o      (out_push),
      .out_entry_o     (out_entry),
      .issued_push_o   (issued_push),
      .issued_entry_o  (issued_entry),
      .fault_push_o    (fault_push),
      .fault_entry_o   (fault_entry),
      .xlat_push_o     (xlat_push),
      .xlat_entry_o    (xlat_entry)
  );

  // Decode the events of each context
  func_mask_t arrive, at_wb, rsp_here, owed_here, give_up;

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      arrive[f] = work_valid_i && (work_func == func_t'(f));
      at_wb[f] = wb_valid && (wb_func == func_t'(f));
      rsp_here[f] = rsp_hit && (rsp_func == func_t'(f));
      owed_here[f] = xlat_rsp_valid_i && rsp_owed && (rsp_func == func_t'(f));
      give_up[f] = pending_q[f] && !rsp_here[f]
                   && (teardown_i[f] || scrub_i[f] || (at_wb[f] && wb_finish));
    end
  end

  // Update context registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      staged_q <= '0;
      sel_q <= '0;
      len_valid_q <= '0;
      leaf_valid_q <= '0;
      leaf_epoch_q <= '0;
      pending_q <= '0;
      gen_q <= '0;
      owed_q <= '0;
      fault_q <= '0;
      busy_q <= '0;
      offset_q <= '0;
      count_q <= '0;
      len_q <= '0;
      lines_q <= '0;
      other_ptr_q <= '0;
    end else begin
      if (!pick_valid_i && other_any) other_ptr_q <= other_func + func_t'(1);

      for (int unsigned f = 0; f < NumFunc; f++) begin
        // Busy from launch to writeback
        if (launch && (launch_func == func_t'(f))) busy_q[f] <= 1'b1;
        else if (at_wb[f]) busy_q[f] <= 1'b0;

        // Drop a leaf whose epoch is gone
        if (leaf_valid_q[f] && (leaf_epoch_q[f] != epoch_i[f])) leaf_valid_q[f] <= 1'b0;

        // Take the translation answer
        if (rsp_here[f]) begin
          pending_q[f] <= 1'b0;
          if (!xlat_rsp_i.retry) begin
            if (xlat_rsp_i.fault != XF_NONE || xlat_rsp_i.leaf.func != func_t'(f)
                || !(D2h ? xlat_rsp_i.leaf.write : xlat_rsp_i.leaf.read)) begin
              fault_q[f] <= 1'b1;
            end else begin
              leaf_valid_q[f] <= 1'b1;
              leaf_epoch_q[f] <= xlat_rsp_i.leaf.epoch;
            end
          end
        end

        // Accept work
        if (arrive[f]) begin
          if (active_q[f]) staged_q[f] <= 1'b1;
          else active_q[f] <= 1'b1;
        end

        // Write back a pass
        if (at_wb[f] && wb_live) begin
          unique case (wb_op)
            OP_ISSUE: begin
              offset_q[f] <= wb_offset;
              count_q[f] <= wb_count;
              len_q[f] <= wb_next_len;
              lines_q[f] <= wb_next_lines;
              if (wb_crossing) leaf_valid_q[f] <= 1'b0;
            end
            OP_PREP: begin
              len_valid_q[f] <= 1'b1;
              len_q[f] <= wb_first_len;
              lines_q[f] <= wb_first_lines;
              if (xlat_push) pending_q[f] <= 1'b1;
            end
            default: ;
          endcase
        end

        // Move the staged descriptor up
        if (at_wb[f] && wb_finish) begin
          sel_q[f] <= !sel_q[f];
          active_q[f] <= staged_q[f] || arrive[f];
          staged_q[f] <= 1'b0;
          offset_q[f] <= '0;
          count_q[f] <= '0;
          len_valid_q[f] <= 1'b0;
          leaf_valid_q[f] <= 1'b0;
          fault_q[f] <= 1'b0;
        end

        // Give up the lookup of an ended descriptor or a torn-down function
        // The lookup can hold a request for long while its slots are full, so the context moves
        // to the other id at once and drops the old answer when it comes. With both ids owed,
        // the next lookup waits for one of the answers.
        if (give_up[f]) begin
          pending_q[f] <= 1'b0;
          owed_q[f][gen_q[f]] <= 1'b1;
          gen_q[f] <= !gen_q[f];
        end
        if (owed_here[f]) owed_q[f][rsp_gen] <= 1'b0;

        // Scrub the function
        if (scrub_i[f]) begin
          active_q[f] <= 1'b0;
          staged_q[f] <= 1'b0;
          len_valid_q[f] <= 1'b0;
          leaf_valid_q[f] <= 1'b0;
          fault_q[f] <= 1'b0;
          offset_q[f] <= '0;
          count_q[f] <= '0;
        end
      end
    end
  end

  // Find the queue of a failed request by its slot
  bsp_ram_1r1w #(
      .Width($bits(qid_t)),
      .Depth(NumSlot)
  ) u_owner_ram (
      .clk_i,
      .rd_en_i  (fail_valid_i),
      .rd_addr_i(fail_slot_i),
      .rd_data_o(fail_qid),
      .wr_en_i  (work_valid_i),
      .wr_addr_i(work_i.slot),
      .wr_data_i(work_qid)
  );

  // Match both notices against every queue, the held halves and the arriving descriptor
  // The read notice leaves a register in the completion intake, so it fans out here without a
  // register of its own, as the owner RAM's output does.
  always_comb begin
    notice = '0;
    if (fail_valid_q) notice[fail_qid] = 1'b1;
    if (read_fail_valid_i) notice[read_fail_queue_i] = 1'b1;

    for (int unsigned f = 0; f < NumFunc; f++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        slot_hit[f][h] = fail_valid_q && (fail_qid == qid(func_t'(f), half_qnum_q[f][h]));
        read_hit[f][h] = read_fail_valid_i
                         && (read_fail_queue_i == qid(func_t'(f), half_qnum_q[f][h]));
      end
    end

    work_notice = (fail_valid_q && (fail_qid == work_qid))
                  || (read_fail_valid_i && (read_fail_queue_i == work_qid));
  end

  // Stop every descriptor of a failed queue, held now or taken until the queue halts
  // Descriptors of one queue and direction arrive in ring order, so each one held or taken after
  // the notice is the failed descriptor or one behind it. The other direction cannot tell and
  // stops at the halt.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
      failed_q <= '0;
      half_qnum_q <= '0;
      half_stop_q <= '0;
      for (int unsigned f = 0; f < NumFunc; f++) half_status_q[f] <= {ST_GATE_DROP, ST_GATE_DROP};
    end else begin
      fail_valid_q <= fail_valid_i;

      for (int unsigned f = 0; f < NumFunc; f++) begin
        for (int unsigned n = 0; n < QueuesPerFunc; n++) begin
          if (halted_i[qid(func_t'(f), queue_t'(n))] || teardown_i[f] || scrub_i[f]) begin
            failed_q[qid(func_t'(f), queue_t'(n))] <= 1'b0;
          end else if (notice[qid(func_t'(f), queue_t'(n))]) begin
            failed_q[qid(func_t'(f), queue_t'(n))] <= 1'b1;
          end
        end

        // Stop the held halves, and give those a read failure stops its status
        // The read notice comes ahead of the failed read's done, and the queue keeps the first
        // failing status of a descriptor, so the failed descriptor's own end must not carry
        // ST_GATE_DROP. The descriptors behind it get no record, and their status is unused.
        for (int unsigned h = 0; h < 2; h++) begin
          if (slot_hit[f][h] || read_hit[f][h] || halted_i[qid(func_t'(f), half_qnum_q[f][h])])
          begin
            half_stop_q[f][h] <= 1'b1;
          end
          if (read_hit[f][h] && !half_stop_q[f][h]) half_status_q[f][h] <= read_fail_status_i;
        end

        // Take the arriving descriptor into the free half
        if (arrive[f]) begin
          half_qnum_q[f][desc_wr_addr[0]] <= work_i.qnum;
          half_stop_q[f][desc_wr_addr[0]] <= halted_i[work_qid] || failed_q[work_qid]
                                             || work_notice;
          half_status_q[f][desc_wr_addr[0]] <= ST_GATE_DROP;
        end
      end
    end
  end

  // Queue the records
  bsp_sched_ctx_out #(
      .D2h        (D2h),
      .OutDepth   (OutDepth),
      .XlatDepth  (XlatDepth),
      .IssuedDepth(IssuedDepth),
      .FaultDepth (FaultDepth)
  ) u_out (
      .clk_i,
      .rst_ni,
      .epoch_i,
      .stage_valid_i (stage_valid),
      .stage_op_i    (stage_op),
      .out_ok_o      (out_ok),
      .xlat_ok_o     (xlat_ok),
      .issued_ok_o   (issued_ok),
      .fault_ok_o    (fault_ok),
      .out_push_i    (out_push),
      .out_entry_i   (out_entry),
      .xlat_push_i   (xlat_push),
      .xlat_entry_i  (xlat_entry),
      .issued_push_i (issued_push),
      .issued_entry_i(issued_entry),
      .fault_push_i  (fault_push),
      .fault_entry_i (fault_entry),
      .req_valid_o,
      .req_ready_i,
      .req_o,
      .xlat_valid_o,
      .xlat_ready_i,
      .xlat_o,
      .issued_valid_o,
      .issued_ready_i,
      .issued_o,
      .fault_valid_o,
      .fault_ready_i,
      .fault_o,
      .queued_o      (queued),
      .queued_old_o  (queued_old)
  );

  // Summary toward the pick and the function unit
  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      ready_o[f] = active_q[f] && len_valid_q[f] && leaf_ok[f] && !busy_q[f] && !pending_q[f]
                   && !fault_q[f] && !teardown_i[f] && !stop[f];
    end
  end

  assign has_work_o = active_q;
  assign len_o = len_q;
  assign lines_o = lines_q;

  for (genvar f = 0; f < NumFunc; f++) begin : g_stage_free
    assign stage_free_o[f] = !staged_q[f];
  end

  // Report holdings of the old epoch and of any state
  always_comb begin
    old_busy_o = queued_old;
    busy_o = active_q | staged_q | pending_q | busy_q | queued;
    for (int unsigned f = 0; f < NumFunc; f++) begin
      if (leaf_valid_q[f] && (leaf_epoch_q[f] != epoch_i[f])) old_busy_o[f] = 1'b1;
    end
    for (int unsigned s = 0; s < CtxNumStage; s++) begin
      if (stage_valid[s] && stage_op[s] == OP_ISSUE && stage_epoch[s] != epoch_i[stage_func[s]])
      begin
        old_busy_o[stage_func[s]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (XlatIdW >= FuncW + 2)
    else $fatal(1, "a lookup id must hold the generation, direction and function");
  end

  // A pick may land in the cycle a teardown or an epoch flip starts. The gate and old_busy cover
  // that request.
  logic pick_ctx_ok;
  assign pick_ctx_ok = active_q[pick_func_i] && len_valid_q[pick_func_i]
                       && leaf_valid_q[pick_func_i] && !busy_q[pick_func_i]
                       && !pending_q[pick_func_i] && !fault_q[pick_func_i];
  `BSP_ASSERT(CtxPickReady, pick_valid_i |-> pick_ctx_ok && accept_o)
  `BSP_ASSERT(CtxWorkFree, work_valid_i |-> !staged_q[work_func])
  `BSP_ASSERT(CtxRspExpected,
              xlat_rsp_valid_i |-> rsp_owed || (pending_q[rsp_func] && rsp_gen == gen_q[rsp_func]))
  `BSP_ASSERT(CtxWritebackBusy, wb_valid |-> busy_q[wb_func])
  for (genvar f = 0; f < NumFunc; f++) begin : g_assert
    logic [1:0] held;
    assign held = {sel_q[f] ? active_q[f] : staged_q[f], sel_q[f] ? staged_q[f] : active_q[f]};

    `BSP_ASSERT(CtxStagedHasActive, staged_q[f] |-> active_q[f])
    `BSP_ASSERT(CtxPendingIdFree, pending_q[f] |-> !owed_now[f])
    for (genvar h = 0; h < 2; h++) begin : g_half
      `BSP_ASSERT(CtxFailedQueueStops,
                  held[h] && failed_q[qid(func_t'(f), half_qnum_q[f][h])] |-> half_stop_q[f][h])
      `BSP_ASSERT(CtxReadFailStops, held[h] && read_hit[f][h] |=> half_stop_q[f][h])
      `BSP_ASSERT(CtxStopStatus,
                  half_status_q[f][h] inside {ST_GATE_DROP, ST_CPL_UR, ST_CPL_CA, ST_POISON, ST_TIMEOUT})
    end
  end
`endif

endmodule
