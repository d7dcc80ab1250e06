// Request scheduler and RQ multiplexer

`include "bsp_assert.svh"

module bsp_sched
  import bsp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Register bus
    input  logic     reg_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_ack_o,
    output reg_rsp_t reg_rsp_o,

    // Function state
    input func_mask_t               func_enabled_i,
    input func_mask_t               func_bme_i,
    input func_mask_t               func_teardown_i,
    input func_mask_t               func_scrub_i,
    input func_sb_t   [NumFunc-1:0] func_sb_i,
    input func_mask_t               epoch_i,

    // Work from the queues
    input  logic                 work_valid_i,
    output logic                 work_ready_o,
    input  work_t                work_i,
    output logic    [NumCtx-1:0] stage_free_o,
    output logic                 issued_valid_o,
    output issued_t              issued_o,

    // Request ends, read failures and queue halts that stop a descriptor
    input logic                     h2d_done_valid_i,
    input req_done_t                h2d_done_i,
    input logic                     d2h_done_valid_i,
    input req_done_t                d2h_done_i,
    input logic                     h2d_fail_valid_i,
    input qid_t                     h2d_fail_queue_i,
    input status_e                  h2d_fail_status_i,
    input logic      [NumQueue-1:0] halted_i,

    // Translation
    output logic      xlat_req_valid_o,
    input  logic      xlat_req_ready_i,
    output xlat_req_t xlat_req_o,
    input  logic      xlat_rsp_valid_i,
    input  xlat_rsp_t xlat_rsp_i,

    // Tags
    input  logic                 fetch_tag_valid_i,
    input  tag_t                 fetch_tag_i,
    input  logic                 data_tag_valid_i,
    input  tag_t                 data_tag_i,
    output logic                 rd_issue_valid_o,
    output rd_issue_t            rd_issue_o,
    input  logic           [1:0] release_valid_i,
    input  quota_release_t [1:0] release_i,

    // Walk reads
    input  logic      walk_valid_i,
    output logic      walk_ready_o,
    input  walk_req_t walk_i,

    // Descriptor fetches
    input  logic       fetch_valid_i,
    output logic       fetch_ready_o,
    input  fetch_req_t fetch_i,

    // Completion records
    input  logic     rec_hdr_valid_i,
    output logic     rec_hdr_ready_o,
    input  rq_hdr_t  rec_hdr_i,
    output logic     rec_drop_o,
    input  logic     rec_data_valid_i,
    output logic     rec_data_ready_o,
    input  rq_beat_t rec_data_i,

    // MSI-X writes
    input  logic     msi_hdr_valid_i,
    output logic     msi_hdr_ready_o,
    input  rq_hdr_t  msi_hdr_i,
    output logic     msi_drop_o,
    input  logic     msi_data_valid_i,
    output logic     msi_data_ready_o,
    input  rq_beat_t msi_data_i,

    // D2H writes
    output logic     wr_req_valid_o,
    input  logic     wr_req_ready_i,
    output wr_req_t  wr_req_o,
    input  logic     wr_hdr_valid_i,
    output logic     wr_hdr_ready_o,
    input  rq_hdr_t  wr_hdr_i,
    output logic     wr_drop_o,
    input  logic     wr_data_valid_i,
    output logic     wr_data_ready_o,
    input  rq_beat_t wr_data_i,

    // Requests out
    output logic   rq_hdr_valid_o,
    input  logic   rq_hdr_ready_i,
    output hdr_t   rq_hdr_o,
    output func_t  rq_hdr_func_o,
    output logic   rq_data_valid_o,
    input  logic   rq_data_ready_i,
    output data_t  rq_data_o,
    output lanes_t rq_data_dw_en_o,
    output logic   rq_data_last_o,

    // Holdings and status
    output func_mask_t old_busy_o,
    output func_mask_t func_busy_o,
    output logic       quota_overcommit_o,
    output logic       [NumFunc-1:0][WeightW-1:0] weight_o,

    // Faults
    output logic   fault_valid_o,
    output fault_t fault_o
);

  import bsp_sched_pkg::*;

  logic init_q;

  // Configuration
  logic [NumFunc-1:0][WeightW-1:0] weight;
  logic [NumFunc-1:0][TagQuotaW-1:0] tag_guarantee, tag_max;
  logic [NumFunc-1:0][LineQuotaW-1:0] line_guarantee, line_max;
  logic [TagCountW-1:0] tag_shared;
  logic [LineCountW-1:0] line_shared;

  // Contexts
  func_mask_t live;
  logic [1:0] work_here;
  func_mask_t rd_stage_free, wr_stage_free;
  logic rd_xlat_valid, wr_xlat_valid, rd_xlat_ready, wr_xlat_ready;
  xlat_req_t rd_xlat, wr_xlat;
  logic rd_rsp_valid, wr_rsp_valid;
  logic rd_accept, wr_accept, rd_issue_busy, wr_issue_busy;
  func_mask_t rd_has_work, wr_has_work, rd_ready, wr_ready;
  logic [NumFunc-1:0][ReqLenW-1:0] rd_len, wr_len;
  logic [NumFunc-1:0][ReqLinesW-1:0] rd_lines;
  logic rd_req_valid, rd_req_ready, wr_out_valid;
  sched_req_t rd_req;
  logic rd_issued_valid, wr_issued_valid, rd_issued_ready, wr_issued_ready;
  issued_t wr_issued;
  logic rd_fault_valid, wr_fault_valid, rd_fault_ready, wr_fault_ready;
  fault_t rd_fault, wr_fault;
  func_mask_t rd_old_busy, wr_old_busy, rd_busy, wr_busy, rq_busy;

  // Outputs this level does not need (write lines, the read-side record port, fill levels)
  /* verilator lint_off UNUSEDSIGNAL */
  logic rd_charge_ready;
  func_mask_t wr_pick_onehot;
  logic [NumFunc-1:0][ReqLinesW-1:0] wr_lines;
  issued_t rd_issued;
  sched_req_t wr_out;
  logic [2:0] h2d_issued_count;
  logic [1:0] gate_fault_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Picks and quotas
  logic rd_pick_valid, wr_pick_valid;
  func_t rd_pick_func, wr_pick_func;
  func_mask_t rd_pick_onehot;
  func_mask_t min_ok, own_block, res_ok, stuck;
  logic charge_valid, charge_ready;
  func_t charge_func;
  logic [ChargeW-1:0] charge_bytes;
  logic internal_release_valid;
  quota_release_t internal_release;

  // Merged outputs
  logic xlat_lock_q, xlat_lock_d2h_q, xlat_take_d2h, xlat_turn_q;
  logic h2d_issued_push, h2d_issued_ready;
  issued_t h2d_issued;
  logic issued_turn_q, issued_take_wr;
  logic gate_fault_push, gate_fault_ready, gate_fault_valid, gate_fault_pop;
  fault_t gate_fault, gate_fault_head;
  logic [1:0] fault_turn_q;
  logic [2:0] fault_src_valid, fault_take;

  // Initialization needs no clearing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_q <= 1'b0;
    else init_q <= 1'b1;
  end

  assign init_done_o = init_q;
  assign weight_o = weight;

  bsp_sched_cfg u_cfg (
      .clk_i,
      .rst_ni,
      .reg_valid_i,
      .reg_req_i,
      .reg_ack_o,
      .reg_rsp_o,
      .weight_o        (weight),
      .tag_guarantee_o (tag_guarantee),
      .tag_max_o       (tag_max),
      .line_guarantee_o(line_guarantee),
      .line_max_o      (line_max),
      .tag_shared_o    (tag_shared),
      .line_shared_o   (line_shared),
      .overcommit_o    (quota_overcommit_o)
  );

  // Work and contexts
  assign live = func_enabled_i & func_bme_i & ~func_teardown_i;
  assign stage_free_o = {wr_stage_free, rd_stage_free};
  assign work_ready_o = stage_free_o[{work_i.dir[0], work_i.func}];
  assign work_here[0] = work_valid_i && work_ready_o && (work_i.dir == DIR_H2D);
  assign work_here[1] = work_valid_i && work_ready_o && (work_i.dir == DIR_D2H);

  // Route answers by the direction bit of the id
  assign rd_rsp_valid = xlat_rsp_valid_i && !xlat_rsp_i.id[FuncW];
  assign wr_rsp_valid = xlat_rsp_valid_i && xlat_rsp_i.id[FuncW];

  bsp_sched_ctx #(
      .D2h     (1'b0),
      .OutDepth(8)
  ) u_rd_ctx (
      .clk_i,
      .rst_ni,
      .teardown_i        (func_teardown_i),
      .scrub_i           (func_scrub_i),
      .epoch_i,
      .func_sb_i,
      .fail_valid_i      (h2d_done_valid_i && (h2d_done_i.status != ST_OK)),
      .fail_slot_i       (h2d_done_i.slot),
      .read_fail_valid_i (h2d_fail_valid_i),
      .read_fail_queue_i (h2d_fail_queue_i),
      .read_fail_status_i(h2d_fail_status_i),
      .halted_i,
      .work_valid_i      (work_here[0]),
      .work_i,
      .stage_free_o      (rd_stage_free),
      .xlat_valid_o      (rd_xlat_valid),
      .xlat_ready_i      (rd_xlat_ready),
      .xlat_o            (rd_xlat),
      .xlat_rsp_valid_i  (rd_rsp_valid),
      .xlat_rsp_i,
      .pick_valid_i      (rd_pick_valid),
      .pick_func_i       (rd_pick_func),
      .accept_o          (rd_accept),
      .issue_busy_o      (rd_issue_busy),
      .has_work_o        (rd_has_work),
      .ready_o           (rd_ready),
      .len_o             (rd_len),
      .lines_o           (rd_lines),
      .req_valid_o       (rd_req_valid),
      .req_ready_i       (rd_req_ready),
      .req_o             (rd_req),
      .issued_valid_o    (rd_issued_valid),
      .issued_ready_i    (rd_issued_ready),
      .issued_o          (rd_issued),
      .fault_valid_o     (rd_fault_valid),
      .fault_ready_i     (rd_fault_ready),
      .fault_o           (rd_fault),
      .old_busy_o        (rd_old_busy),
      .busy_o            (rd_busy)
  );

  bsp_sched_ctx #(
      .D2h     (1'b1),
      .OutDepth(4)
  ) u_wr_ctx (
      .clk_i,
      .rst_ni,
      .teardown_i        (func_teardown_i),
      .scrub_i           (func_scrub_i),
      .epoch_i,
      .func_sb_i,
      .fail_valid_i      (d2h_done_valid_i && (d2h_done_i.status != ST_OK)),
      .fail_slot_i       (d2h_done_i.slot),
      .read_fail_valid_i (1'b0),
      .read_fail_queue_i ('0),
      .read_fail_status_i(ST_OK),
      .halted_i,
      .work_valid_i      (work_here[1]),
      .work_i,
      .stage_free_o      (wr_stage_free),
      .xlat_valid_o      (wr_xlat_valid),
      .xlat_ready_i      (wr_xlat_ready),
      .xlat_o            (wr_xlat),
      .xlat_rsp_valid_i  (wr_rsp_valid),
      .xlat_rsp_i,
      .pick_valid_i      (wr_pick_valid),
      .pick_func_i       (wr_pick_func),
      .accept_o          (wr_accept),
      .issue_busy_o      (wr_issue_busy),
      .has_work_o        (wr_has_work),
      .ready_o           (wr_ready),
      .len_o             (wr_len),
      .lines_o           (wr_lines),
      .req_valid_o       (wr_out_valid),
      .req_ready_i       (wr_req_ready_i),
      .req_o             (wr_out),
      .issued_valid_o    (wr_issued_valid),
      .issued_ready_i    (wr_issued_ready),
      .issued_o          (wr_issued),
      .fault_valid_o     (wr_fault_valid),
      .fault_ready_i     (wr_fault_ready),
      .fault_o           (wr_fault),
      .old_busy_o        (wr_old_busy),
      .busy_o            (wr_busy)
  );

  // Write requests to the staging unit
  assign wr_req_valid_o = wr_out_valid;
  assign wr_req_o = '{
          func: wr_out.func,
          qnum: wr_out.qnum,
          slot: wr_out.slot,
          epoch: wr_out.epoch,
          xfunc: wr_out.xfunc,
          write_ok: wr_out.perm_ok,
          host_addr: wr_out.host_addr,
          dev_off: wr_out.dev_off,
          len: wr_out.len
      };

  // Translation requests of both directions
  always_comb begin
    if (xlat_lock_q) xlat_take_d2h = xlat_lock_d2h_q;
    else xlat_take_d2h = wr_xlat_valid && (!rd_xlat_valid || xlat_turn_q);
  end

  assign xlat_req_valid_o = rd_xlat_valid || wr_xlat_valid;
  assign xlat_req_o = xlat_take_d2h ? wr_xlat : rd_xlat;
  assign rd_xlat_ready = xlat_req_ready_i && !xlat_take_d2h;
  assign wr_xlat_ready = xlat_req_ready_i && xlat_take_d2h;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_lock_q <= 1'b0;
      xlat_lock_d2h_q <= 1'b0;
      xlat_turn_q <= 1'b0;
    end else begin
      xlat_lock_q <= xlat_req_valid_o && !xlat_req_ready_i;
      xlat_lock_d2h_q <= xlat_take_d2h;
      if (xlat_req_valid_o && xlat_req_ready_i) xlat_turn_q <= !xlat_take_d2h;
    end
  end

  // Picks and quotas
  bsp_sched_quota #(
      .NumRelease(3)
  ) u_quota (
      .clk_i,
      .rst_ni,
      .tag_guarantee_i (tag_guarantee),
      .tag_max_i       (tag_max),
      .line_guarantee_i(line_guarantee),
      .line_max_i      (line_max),
      .tag_shared_i    (tag_shared),
      .line_shared_i   (line_shared),
      .need_lines_i    (rd_lines),
      .grant_valid_i   (rd_pick_valid),
      .grant_onehot_i  (rd_pick_onehot),
      .release_valid_i ({internal_release_valid, release_valid_i}),
      .release_i       ({internal_release, release_i}),
      .min_ok_o        (min_ok),
      .own_block_o     (own_block),
      .res_ok_o        (res_ok),
      .stuck_o         (stuck)
  );

  bsp_sched_drr #(
      .HasQuota(1'b1)
  ) u_rd_drr (
      .clk_i,
      .rst_ni,
      .weight_i      (weight),
      .active_i      (live),
      .has_work_i    (rd_has_work),
      .ready_i       (rd_ready),
      .len_i         (rd_len),
      .scrub_i       (func_scrub_i),
      .issue_busy_i  (rd_issue_busy),
      .min_ok_i      (min_ok),
      .own_block_i   (own_block),
      .res_ok_i      (res_ok),
      .stuck_i       (stuck),
      .accept_i      (rd_accept),
      .charge_valid_i(1'b0),
      .charge_ready_o(rd_charge_ready),
      .charge_func_i ('0),
      .charge_bytes_i('0),
      .pick_valid_o  (rd_pick_valid),
      .pick_func_o   (rd_pick_func),
      .pick_onehot_o (rd_pick_onehot)
  );

  bsp_sched_drr #(
      .HasQuota(1'b0)
  ) u_wr_drr (
      .clk_i,
      .rst_ni,
      .weight_i      (weight),
      .active_i      (live),
      .has_work_i    (wr_has_work),
      .ready_i       (wr_ready),
      .len_i         (wr_len),
      .scrub_i       (func_scrub_i),
      .issue_busy_i  (wr_issue_busy),
      .min_ok_i      ('0),
      .own_block_i   ('0),
      .res_ok_i      ('1),
      .stuck_i       ('0),
      .accept_i      (wr_accept && wr_req_ready_i),
      .charge_valid_i(charge_valid),
      .charge_ready_o(charge_ready),
      .charge_func_i (charge_func),
      .charge_bytes_i(charge_bytes),
      .pick_valid_o  (wr_pick_valid),
      .pick_func_o   (wr_pick_func),
      .pick_onehot_o (wr_pick_onehot)
  );

  // RQ
  bsp_sched_rq u_rq (
      .clk_i,
      .rst_ni,
      .func_bme_i,
      .func_teardown_i,
      .func_scrub_i,
      .pf_epoch_i     (epoch_i[0]),
      .walk_valid_i,
      .walk_ready_o,
      .walk_i,
      .fetch_valid_i,
      .fetch_ready_o,
      .fetch_i,
      .fetch_tag_valid_i,
      .fetch_tag_i,
      .rec_hdr_valid_i,
      .rec_hdr_ready_o,
      .rec_hdr_i,
      .rec_drop_o,
      .rec_data_valid_i,
      .rec_data_ready_o,
      .rec_data_i,
      .msi_hdr_valid_i,
      .msi_hdr_ready_o,
      .msi_hdr_i,
      .msi_drop_o,
      .msi_data_valid_i,
      .msi_data_ready_o,
      .msi_data_i,
      .read_valid_i   (rd_req_valid),
      .read_ready_o   (rd_req_ready),
      .read_i         (rd_req),
      .data_tag_valid_i,
      .data_tag_i,
      .wr_hdr_valid_i,
      .wr_hdr_ready_o,
      .wr_hdr_i,
      .wr_drop_o,
      .wr_data_valid_i,
      .wr_data_ready_o,
      .wr_data_i,
      .rq_hdr_valid_o,
      .rq_hdr_ready_i,
      .rq_hdr_o,
      .rq_hdr_func_o,
      .rq_data_valid_o,
      .rq_data_ready_i,
      .rq_data_o,
      .rq_data_dw_en_o,
      .rq_data_last_o,
      .rd_issue_valid_o,
      .rd_issue_o,
      .charge_valid_o (charge_valid),
      .charge_ready_i (charge_ready),
      .charge_func_o  (charge_func),
      .charge_bytes_o (charge_bytes),
      .issued_valid_o (h2d_issued_push),
      .issued_ready_i (h2d_issued_ready),
      .issued_o       (h2d_issued),
      .fault_valid_o  (gate_fault_push),
      .fault_ready_i  (gate_fault_ready),
      .fault_o        (gate_fault),
      .release_valid_o(internal_release_valid),
      .release_o      (internal_release),
      .busy_o         (rq_busy)
  );

  // Descriptor ends of both directions
  logic h2d_issued_valid, h2d_issued_pop;
  issued_t h2d_issued_head;

  bsp_fifo #(
      .Width($bits(issued_t)),
      .Depth(4)
  ) u_h2d_issued_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (h2d_issued_push),
      .in_ready_o (h2d_issued_ready),
      .in_data_i  (h2d_issued),
      .out_valid_o(h2d_issued_valid),
      .out_ready_i(h2d_issued_pop),
      .out_data_o (h2d_issued_head),
      .count_o    (h2d_issued_count)
  );

  // Read descriptors end on the RQ side, so this port of the read contexts stays idle
  assign rd_issued_ready = 1'b1;

  assign issued_take_wr = wr_issued_valid && (!h2d_issued_valid || issued_turn_q);
  assign issued_valid_o = h2d_issued_valid || wr_issued_valid;
  assign issued_o = issued_take_wr ? wr_issued : h2d_issued_head;
  assign wr_issued_ready = issued_take_wr;
  assign h2d_issued_pop = h2d_issued_valid && !issued_take_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issued_turn_q <= 1'b0;
    else if (issued_valid_o) issued_turn_q <= !issued_take_wr;
  end

  // Faults
  bsp_fifo #(
      .Width($bits(fault_t)),
      .Depth(2)
  ) u_gate_fault_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (gate_fault_push),
      .in_ready_o (gate_fault_ready),
      .in_data_i  (gate_fault),
      .out_valid_o(gate_fault_valid),
      .out_ready_i(gate_fault_pop),
      .out_data_o (gate_fault_head),
      .count_o    (gate_fault_count)
  );

  // Take one fault per cycle in turn
  assign fault_src_valid = {gate_fault_valid, wr_fault_valid, rd_fault_valid};

  always_comb begin
    fault_take = '0;
    unique case (fault_turn_q)
      2'd1: begin
        if (fault_src_valid[1]) fault_take[1] = 1'b1;
        else if (fault_src_valid[2]) fault_take[2] = 1'b1;
        else if (fault_src_valid[0]) fault_take[0] = 1'b1;
      end
      2'd2: begin
        if (fault_src_valid[2]) fault_take[2] = 1'b1;
        else if (fault_src_valid[0]) fault_take[0] = 1'b1;
        else if (fault_src_valid[1]) fault_take[1] = 1'b1;
      end
      default: begin
        if (fault_src_valid[0]) fault_take[0] = 1'b1;
        else if (fault_src_valid[1]) fault_take[1] = 1'b1;
        else if (fault_src_valid[2]) fault_take[2] = 1'b1;
      end
    endcase
  end

  assign rd_fault_ready = fault_take[0];
  assign wr_fault_ready = fault_take[1];
  assign gate_fault_pop = fault_take[2];
  assign fault_valid_o = (fault_take != '0);
  assign fault_o = fault_take[0] ? rd_fault : fault_take[1] ? wr_fault : gate_fault_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_turn_q <= '0;
    end else if (fault_valid_o) begin
      fault_turn_q <= fault_take[0] ? 2'd1 : fault_take[1] ? 2'd2 : 2'd0;
    end
  end

  // Holdings
  assign old_busy_o  = rd_old_busy | wr_old_busy;
  assign func_busy_o = rd_busy | wr_busy | rq_busy;

`ifndef SYNTHESIS
  `BSP_ASSERT(SchedWorkStable, work_valid_i && !work_ready_o |=> work_valid_i && $stable(work_i))
  `BSP_ASSERT(SchedXlatStable,
              xlat_req_valid_o && !xlat_req_ready_i |=> xlat_req_valid_o && $stable(xlat_req_o))
  `BSP_ASSERT_STABLE(SchedWrReqStable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `BSP_ASSERT(SchedRegAckOnRequest, reg_ack_o |-> reg_valid_i)
  `BSP_ASSERT(SchedReadDirectUnused, !rd_issued_valid)
  `BSP_ASSERT(SchedWorkDirection, work_valid_i |-> work_i.dir inside {DIR_H2D, DIR_D2H})
  `BSP_ASSERT_KNOWN(SchedRqHdrValidKnown, rq_hdr_valid_o)
  `BSP_ASSERT_KNOWN(SchedRqDataValidKnown, rq_data_valid_o)
  `BSP_ASSERT_KNOWN(SchedIssuedValidKnown, issued_valid_o)
`endif

endmodule
