// Stale walk proof

module bsp_xlat_walk_props
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic                                reg_valid_i,
    input reg_req_t                            reg_req_i,
    input logic                                reg_ack_o,
    input logic       [NumXlatClient-1:0]      req_valid_i,
    input logic       [NumXlatClient-1:0]      req_ready_o,
    input xlat_req_t  [NumXlatClient-1:0]      req_i,
    input logic       [NumXlatClient-1:0]      rsp_valid_o,
    input xlat_rsp_t  [NumXlatClient-1:0]      rsp_o,
    input logic                                walk_valid_o,
    input logic                                walk_ready_i,
    input walk_req_t                           walk_o,
    input logic                                walk_cpl_valid_i,
    input walk_cpl_t                           walk_cpl_i,
    input func_mask_t                          epoch_o,
    input func_mask_t                          inv_req_i,
    input func_mask_t                          inv_done_o,

    // Invalidation engine
    input func_mask_t flip,
    input logic       mark,
    input func_mask_t scope_mask,

    // Walkers
    input logic [NumWalker-1:0][1:0] walker_state,
    input func_t [NumWalker-1:0]     walker_func,
    input logic                      start_valid,
    input walker_t                   start_walker,
    input func_t                     start_func,
    input logic                      cpl_valid,
    input walker_t                   cpl_walker,
    input logic                      group_push,
    input logic                      large_write,
    input func_t                     large_stage_func,
    input func_t                     large_write_func,
    input logic                      upper_write,

    // Lookup pipeline
    input logic    leaf_fill,
    input logic    leaf_fill_done,
    input walker_t leaf_fill_done_walker,
    input logic    p3_valid,
    input logic    [1:0] p3_kind,
    input walker_t p3_walker,
    input logic    respond,
    input logic    respond_retry
);

  localparam logic [1:0] WalkerIdle = 2'd0;
  localparam logic [1:0] OpRespond = 2'd1;
  localparam int unsigned GroupCountW = 2;

  logic started_q;
  logic [NumWalker-1:0] active, marked_now, doomed_now, doomed_q;
  logic [NumWalker-1:0] read_open_q;
  logic [NumWalker-1:0][GroupCountW-1:0] groups_q;
  logic stage1_doomed_q, stage2_doomed_q, stage1_doomed_now, stage2_doomed_now;
  logic source_doomed;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Hold register accesses and lookups until taken
  logic reg_held_q;
  reg_req_t reg_prev_q;
  logic [NumXlatClient-1:0] req_held_q;
  xlat_req_t [NumXlatClient-1:0] req_prev_q;
  func_mask_t inv_req_prev_q, inv_done_prev_q;

  always_ff @(posedge clk_i) begin
    reg_held_q <= rst_ni && reg_valid_i && !reg_ack_o;
    reg_prev_q <= reg_req_i;
    req_held_q <= {NumXlatClient{rst_ni}} & req_valid_i & ~req_ready_o;
    req_prev_q <= req_i;
    inv_req_prev_q <= rst_ni ? inv_req_i : '0;
    inv_done_prev_q <= rst_ni ? inv_done_o : '0;
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (reg_held_q) assume (reg_valid_i && reg_req_i == reg_prev_q);
      assume (reg_req_i.addr[2:0] == '0);
      for (int unsigned c = 0; c < NumXlatClient; c++) begin
        if (req_held_q[c]) assume (req_valid_i[c] && req_i[c] == req_prev_q[c]);
      end
      assume ((inv_req_prev_q & ~inv_done_prev_q & ~inv_req_i) == '0);
      assume ((inv_done_prev_q & inv_req_i) == '0);
    end
  end

  // Answer only walk reads that were sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalker; w++) begin
        if (walk_cpl_valid_i && walk_cpl_i.walker == walker_t'(w)) read_open_q[w] <= 1'b0;
        if (walk_valid_o && walk_ready_i && walk_o.walker == walker_t'(w)) read_open_q[w] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni && walk_cpl_valid_i) assume (read_open_q[walk_cpl_i.walker]);
  end

  // Doom a walk when a mark covers it or its function's epoch flips
  always_comb begin
    for (int unsigned w = 0; w < NumWalker; w++) begin
      active[w] = walker_state[w] != WalkerIdle;
      marked_now[w] = mark && scope_mask[walker_func[w]] && active[w];
      doomed_now[w] = doomed_q[w] || marked_now[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doomed_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalker; w++) begin
        if (start_valid && start_walker == walker_t'(w)) begin
          doomed_q[w] <= mark && scope_mask[start_func];
        end else begin
          doomed_q[w] <= doomed_now[w] || (active[w] && flip[walker_func[w]]);
        end
      end
    end
  end

  // Carry the doom of a walk through the two associative fill stages
  assign source_doomed = doomed_now[cpl_walker] || flip[walker_func[cpl_walker]];
  assign stage1_doomed_now = stage1_doomed_q || (mark && scope_mask[large_stage_func]);
  assign stage2_doomed_now = stage2_doomed_q || (mark && scope_mask[large_write_func]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_doomed_q <= 1'b0;
      stage2_doomed_q <= 1'b0;
    end else begin
      if (cpl_valid) stage1_doomed_q <= source_doomed;
      stage2_doomed_q <= stage1_doomed_now || flip[large_stage_func];
    end
  end

  // Count leaf groups queued by each walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalker; w++) begin
        groups_q[w] <= groups_q[w]
                     + GroupCountW'(group_push && cpl_walker == walker_t'(w))
                     - GroupCountW'(leaf_fill_done && leaf_fill_done_walker == walker_t'(w));
      end
    end
  end

  // Check stale walks and returned epochs
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      WalkDoomedNoLeafFill : assert (!leaf_fill || !doomed_now[p3_walker]);
      WalkLeafFillOwner : assert (!leaf_fill || (active[p3_walker] && groups_q[p3_walker] != '0));
      WalkDoomedNoLargeFill : assert (!large_write || !stage2_doomed_now);
      WalkDoomedNoUpperFill : assert (!upper_write || !stage2_doomed_now);
      // A response formed in the cycle of the mark still carries the old epoch, so the drain
      // covers it and only earlier marks count.
      WalkDoomedNoReturn :
      assert (!(p3_valid && p3_kind == OpRespond && respond && !respond_retry)
              || !doomed_q[p3_walker]);
      WalkStartIdleGroups : assert (!start_valid || groups_q[start_walker] == '0);
      WalkCplOpen : assert (!cpl_valid || active[cpl_walker]);
    end
  end

  for (genvar c = 0; c < NumXlatClient; c++) begin : g_client
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        XlatResponseEpoch :
        assert (!(rsp_valid_o[c] && !rsp_o[c].retry && rsp_o[c].fault == XF_NONE)
                || rsp_o[c].leaf.epoch == epoch_o[rsp_o[c].leaf.func]);
      end
    end
  end

  // Reach the races
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      WalkCoverDoomedCpl : cover (cpl_valid && doomed_q[cpl_walker]);
      WalkCoverStartAtMark : cover (start_valid && mark);
      WalkCoverLeafFill : cover (leaf_fill);
      WalkCoverLargeFill : cover (large_write);
      WalkCoverReturn : cover (p3_valid && p3_kind == OpRespond && respond && !respond_retry);
      WalkCoverMarkWhileWalking : cover (marked_now != '0);
    end
  end

endmodule

bind bsp_xlat bsp_xlat_walk_props u_walk_props (
    .clk_i,
    .rst_ni,
    .reg_valid_i,
    .reg_req_i,
    .reg_ack_o,
    .req_valid_i,
    .req_ready_o,
    .req_i,
    .rsp_valid_o,
    .rsp_o,
    .walk_valid_o,
    .walk_ready_i,
    .walk_o,
    .walk_cpl_valid_i,
    .walk_cpl_i,
    .epoch_o,
    .inv_req_i,
    .inv_done_o,
    .flip                 (flip),
    .mark                 (mark),
    .scope_mask           (scope.mask),
    .walker_state         (u_walk.state_q),
    .walker_func          (u_walk.func_q),
    .start_valid          (start_valid),
    .start_walker         (start.walker),
    .start_func           (start.func),
    .cpl_valid            (u_walk.cpl_valid_q),
    .cpl_walker           (u_walk.cpl_walker),
    .group_push           (u_walk.group_push),
    .large_write          (u_large.write),
    .large_stage_func     (u_walk.large_q.entry.func),
    .large_write_func     (u_large.f2_fill_q.entry.func),
    .upper_write          (u_upper.write),
    .leaf_fill            (u_lookup.u_leaf.fill_i),
    .leaf_fill_done       (leaf_fill_done),
    .leaf_fill_done_walker(leaf_fill_done_walker),
    .p3_valid             (u_lookup.p3_q.valid),
    .p3_kind              (u_lookup.p3_q.kind),
    .p3_walker            (u_lookup.p3_q.walker),
    .respond              (u_lookup.respond),
    .respond_retry        (u_lookup.rsp.retry)
);
