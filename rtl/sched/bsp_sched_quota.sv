// Tag and line quotas

`include "bsp_assert.svh"

module bsp_sched_quota
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
#(
    parameter int unsigned NumRelease = 3,
    parameter int unsigned QuietCycles = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [   NumFunc-1:0][ TagQuotaW-1:0] tag_guarantee_i,
    input logic [   NumFunc-1:0][ TagQuotaW-1:0] tag_max_i,
    input logic [   NumFunc-1:0][LineQuotaW-1:0] line_guarantee_i,
    input logic [   NumFunc-1:0][LineQuotaW-1:0] line_max_i,
    input logic [ TagCountW-1:0]                 tag_shared_i,
    input logic [LineCountW-1:0]                 line_shared_i,

    // Lines of each function's next read
    input logic [NumFunc-1:0][ReqLinesW-1:0] need_lines_i,

    // Grant from the read pick
    input logic       grant_valid_i,
    input func_mask_t grant_onehot_i,

    // Returns
    input logic           [NumRelease-1:0] release_valid_i,
    input quota_release_t [NumRelease-1:0] release_i,

    // Admission, registered
    output func_mask_t min_ok_o,
    output func_mask_t own_block_o,
    output func_mask_t res_ok_o,
    // Waiting for room that no read has returned for QuietCycles cycles
    output func_mask_t stuck_o
);

  localparam int unsigned TagRetW = $clog2(NumRelease + 1);
  localparam int unsigned LineRetW = $clog2(NumRelease * (2 ** ReqLinesW - 1) + 1);
  localparam int unsigned TagDeltaW = TagRetW + 1;
  localparam int unsigned LineDeltaW = LineRetW + 1;
  localparam int unsigned DiffW = LineCountW + 2;
  localparam int unsigned ReachW = LineCountW + 1;
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);

  typedef logic [TagRetW-1:0] tag_ret_t;
  typedef logic [LineRetW-1:0] line_ret_t;
  typedef logic [ReqLinesW-1:0] need_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic [ReachW-1:0] reach_t;
  typedef logic signed [TagDeltaW-1:0] tag_step_t;
  typedef logic signed [LineDeltaW-1:0] line_step_t;

  // Check that a request of need lines fits a signed room
  function automatic logic fits(need_t need, diff_t room);
    return !room[DiffW-1] && ((|room[DiffW-2:ReqLinesW]) || (need <= room[ReqLinesW-1:0]));
  endfunction

  logic [NumFunc-1:0][TagCountW-1:0] tag_used_q, tag_held_q;
  logic [NumFunc-1:0][LineCountW-1:0] line_used_q, line_held_q;
  logic [TagCountW-1:0] tag_total_q, tag_shared_use_q;
  logic [LineCountW-1:0] line_total_q, line_shared_use_q;
  func_mask_t min_ok_q, own_q, res_ok_q, stuck_q, tag_from_shared_q;
  need_t [NumFunc-1:0] line_from_shared_q;

  tag_ret_t [NumFunc-1:0] tag_ret, tag_held_ret;
  line_ret_t [NumFunc-1:0] line_ret, line_held_ret;
  tag_ret_t [NumRelease-1:0] port_tag_ret, port_tag_held_ret;
  line_ret_t [NumRelease-1:0] port_line_ret, port_line_held_ret;
  logic [NumRelease-1:0][TagCountW-1:0] port_tag_held;
  logic [NumRelease-1:0][LineCountW-1:0] port_line_held;
  logic [NumRelease-1:0][NumFunc-1:0] port_hit;
  logic [TagCountW-1:0] grant_tag_shared, tag_ret_total, tag_held_ret_total;
  logic [LineCountW-1:0] grant_lines, grant_line_shared, line_ret_total, line_held_ret_total;
  logic [NumRelease-1:0] first_of_func;

  // Register returns once. Counting them a cycle late only delays a grant.
  logic [NumRelease-1:0] release_valid_q;
  quota_release_t [NumRelease-1:0] release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
      release_q <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      release_q <= release_i;
    end
  end

  // Sum the returns of each function at its first port, shared holdings first
  always_comb begin
    for (int unsigned p = 0; p < NumRelease; p++) begin
      first_of_func[p] = release_valid_q[p];
      port_tag_ret[p]  = '0;
      port_line_ret[p] = '0;
      for (int unsigned q = 0; q < NumRelease; q++) begin
        if (release_valid_q[q] && (release_q[q].func == release_q[p].func)) begin
          if (q < p) first_of_func[p] = 1'b0;
          port_tag_ret[p]  = port_tag_ret[p] + TagRetW'(release_q[q].tag);
          port_line_ret[p] = port_line_ret[p] + LineRetW'(release_q[q].lines);
        end
      end
      port_tag_held[p] = tag_held_q[release_q[p].func];
      port_line_held[p] = line_held_q[release_q[p].func];
      port_tag_held_ret[p] = (TagCountW'(port_tag_ret[p]) < port_tag_held[p])
                             ? port_tag_ret[p] : TagRetW'(port_tag_held[p]);
      port_line_held_ret[p] = (LineCountW'(port_line_ret[p]) < port_line_held[p])
                              ? port_line_ret[p] : LineRetW'(port_line_held[p]);
      for (int unsigned f = 0; f < NumFunc; f++) begin
        port_hit[p][f] = first_of_func[p] && (release_q[p].func == func_t'(f));
      end
    end
  end

  // Hand each function the sums of its first port
  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      tag_ret[f] = '0;
      line_ret[f] = '0;
      tag_held_ret[f] = '0;
      line_held_ret[f] = '0;
      for (int unsigned p = 0; p < NumRelease; p++) begin
        if (port_hit[p][f]) begin
          tag_ret[f] |= port_tag_ret[p];
          line_ret[f] |= port_line_ret[p];
          tag_held_ret[f] |= port_tag_held_ret[p];
          line_held_ret[f] |= port_line_held_ret[p];
        end
      end
    end
  end

  // Count the totals
  always_comb begin
    tag_ret_total = '0;
    line_ret_total = '0;
    tag_held_ret_total = '0;
    line_held_ret_total = '0;
    for (int unsigned p = 0; p < NumRelease; p++) begin
      if (release_valid_q[p]) begin
        tag_ret_total  = tag_ret_total + TagCountW'(release_q[p].tag);
        line_ret_total = line_ret_total + LineCountW'(release_q[p].lines);
      end
      if (first_of_func[p]) begin
        tag_held_ret_total  = tag_held_ret_total + TagCountW'(port_tag_held_ret[p]);
        line_held_ret_total = line_held_ret_total + LineCountW'(port_line_held_ret[p]);
      end
    end
  end

  // Select the granted function's charge
  always_comb begin
    grant_lines = '0;
    grant_tag_shared = '0;
    grant_line_shared = '0;
    for (int unsigned f = 0; f < NumFunc; f++) begin
      if (grant_onehot_i[f]) begin
        grant_lines |= LineCountW'(need_lines_i[f]);
        grant_tag_shared |= TagCountW'(tag_from_shared_q[f]);
        grant_line_shared |= LineCountW'(line_from_shared_q[f]);
      end
    end
  end

  // Form each function's change as a small signed step before the wide add
  tag_step_t [NumFunc-1:0] tag_used_step, tag_held_step;
  line_step_t [NumFunc-1:0] line_used_step, line_held_step;

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      logic grant;
      grant = grant_valid_i && grant_onehot_i[f];
      tag_used_step[f] = TagDeltaW'(grant) - TagDeltaW'(tag_ret[f]);
      tag_held_step[f] = TagDeltaW'(grant && tag_from_shared_q[f]) - TagDeltaW'(tag_held_ret[f]);
      line_used_step[f] = (grant ? LineDeltaW'(need_lines_i[f]) : '0) - LineDeltaW'(line_ret[f]);
      line_held_step[f] = (grant ? LineDeltaW'(line_from_shared_q[f]) : '0)
                          - LineDeltaW'(line_held_ret[f]);
    end
  end

  // Update counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_used_q <= '0;
      tag_held_q <= '0;
      line_used_q <= '0;
      line_held_q <= '0;
      tag_total_q <= '0;
      line_total_q <= '0;
      tag_shared_use_q <= '0;
      line_shared_use_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        tag_used_q[f]  <= tag_used_q[f] + TagCountW'($signed(tag_used_step[f]));
        tag_held_q[f]  <= tag_held_q[f] + TagCountW'($signed(tag_held_step[f]));
        line_used_q[f] <= line_used_q[f] + LineCountW'($signed(line_used_step[f]));
        line_held_q[f] <= line_held_q[f] + LineCountW'($signed(line_held_step[f]));
      end
      tag_total_q <= tag_total_q + TagCountW'(grant_valid_i) - tag_ret_total;
      line_total_q <= line_total_q + (grant_valid_i ? grant_lines : '0) - line_ret_total;
      tag_shared_use_q <= tag_shared_use_q + (grant_valid_i ? grant_tag_shared : '0)
                          - tag_held_ret_total;
      line_shared_use_q <= line_shared_use_q + (grant_valid_i ? grant_line_shared : '0)
                           - line_held_ret_total;
    end
  end

  // Find the rooms shared by every function
  logic tag_total_ok, tag_shared_room;
  diff_t line_total_room, line_shared_room;

  always_comb begin
    tag_total_ok = tag_total_q < TagCountW'(NumDataTag);
    tag_shared_room = tag_shared_use_q < tag_shared_i;
    line_total_room = diff_t'(NumLine) - diff_t'(line_total_q);
    line_shared_room = diff_t'(line_shared_i) - diff_t'(line_shared_use_q);
  end

  // Count the cycles since tags and lines last went back to the pool and to the block
  localparam int unsigned RoomTagPool = 0;
  localparam int unsigned RoomLinePool = 1;
  localparam int unsigned RoomTagTotal = 2;
  localparam int unsigned RoomLineTotal = 3;
  localparam int unsigned NumRoom = 4;

  logic [NumRoom-1:0] room_freed, room_quiet;
  logic [NumRoom-1:0][QuietW-1:0] quiet_count_q;

  always_comb begin
    room_freed[RoomTagPool] = tag_held_ret_total != '0;
    room_freed[RoomLinePool] = line_held_ret_total != '0;
    room_freed[RoomTagTotal] = tag_ret_total != '0;
    room_freed[RoomLineTotal] = line_ret_total != '0;
    for (int unsigned r = 0; r < NumRoom; r++) begin
      room_quiet[r] = quiet_count_q[r] == QuietW'(QuietCycles);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= {NumRoom{QuietW'(QuietCycles)}};
    end else begin
      for (int unsigned r = 0; r < NumRoom; r++) begin
        if (room_freed[r]) quiet_count_q[r] <= '0;
        else if (!room_quiet[r]) quiet_count_q[r] <= quiet_count_q[r] + QuietW'(1);
      end
    end
  end

  // Find the most that each function's guarantee and the shared pool can ever give
  reach_t [NumFunc-1:0] line_reach_q;
  func_mask_t tag_unreachable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_reach_q <= '0;
      tag_unreachable_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        line_reach_q[f] <= reach_t'(line_guarantee_i[f]) + reach_t'(line_shared_i);
        tag_unreachable_q[f] <= (tag_guarantee_i[f] == '0) && (tag_shared_i == '0);
      end
    end
  end

  // Admit each function by comparing its need with the room left below each limit
  func_mask_t min_ok_d, own_d, res_ok_d, stuck_d, tag_from_shared_d;
  need_t [NumFunc-1:0] line_from_shared_d;

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      logic tag_guar, tag_own, tag_shared_ok;
      logic line_guar, line_own, line_total_ok, line_shared_ok, line_unreachable;
      diff_t min_room, max_room;
      need_t need, line_over;
      need = need_lines_i[f];
      tag_guar = tag_used_q[f] < TagCountW'(tag_guarantee_i[f]);
      tag_own = !tag_guar && (tag_used_q[f] >= TagCountW'(tag_max_i[f]));
      tag_shared_ok = tag_guar || tag_shared_room;
      min_room = diff_t'(line_guarantee_i[f]) - diff_t'(line_used_q[f]);
      max_room = diff_t'(line_max_i[f]) - diff_t'(line_used_q[f]);
      line_guar = fits(need, min_room);
      if (line_guar) line_over = '0;
      else if (min_room[DiffW-1]) line_over = need;
      else line_over = need - min_room[ReqLinesW-1:0];
      line_own = !line_guar && !fits(need, max_room);
      line_unreachable = (line_reach_q[f] < reach_t'(2 ** ReqLinesW))
                         && (need > line_reach_q[f][ReqLinesW-1:0]);
      line_total_ok = fits(need, line_total_room);
      line_shared_ok = line_guar || fits(line_over, line_shared_room);
      min_ok_d[f] = tag_guar && line_guar && tag_total_ok && line_total_ok;
      // A read that the guarantee and the whole pool can never cover counts as blocked by the
      // function's own limits, because holding the pick for it would stop every function
      own_d[f] = tag_own || line_own || tag_unreachable_q[f] || line_unreachable;
      res_ok_d[f] = !(tag_own || line_own) && tag_total_ok && line_total_ok && tag_shared_ok
                    && line_shared_ok;
      stuck_d[f] = (!tag_shared_ok && room_quiet[RoomTagPool])
                   || (!line_shared_ok && room_quiet[RoomLinePool])
                   || (!tag_total_ok && room_quiet[RoomTagTotal])
                   || (!line_total_ok && room_quiet[RoomLineTotal]);
      tag_from_shared_d[f] = !tag_guar;
      line_from_shared_d[f] = line_over;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_ok_q <= '0;
      own_q <= '0;
      res_ok_q <= '0;
      stuck_q <= '0;
      tag_from_shared_q <= '0;
      line_from_shared_q <= '0;
    end else begin
      min_ok_q <= min_ok_d;
      own_q <= own_d;
      res_ok_q <= res_ok_d;
      stuck_q <= stuck_d;
      tag_from_shared_q <= tag_from_shared_d;
      line_from_shared_q <= line_from_shared_d;
    end
  end

  assign min_ok_o = min_ok_q;
  assign own_block_o = own_q;
  assign res_ok_o = res_ok_q;
  assign stuck_o = stuck_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(QuotaTagsExist, tag_total_q <= TagCountW'(NumDataTag))
  `BSP_ASSERT(QuotaLinesExist, line_total_q <= LineCountW'(NumLine))
  `BSP_ASSERT(QuotaSharedTagsCounted, tag_shared_use_q <= tag_total_q)
  `BSP_ASSERT(QuotaSharedLinesCounted, line_shared_use_q <= line_total_q)
  `BSP_ASSERT(QuotaGrantOneHot, grant_valid_i |-> $onehot(grant_onehot_i))
  `BSP_ASSERT(QuotaGrantAdmitted, grant_valid_i |-> (grant_onehot_i & ~res_ok_q) == '0)
  `BSP_ASSERT(QuotaStuckWaits, (stuck_q & res_ok_q) == '0)
  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    `BSP_ASSERT(QuotaTagReturnHeld, TagCountW'(tag_ret[f]) <= tag_used_q[f])
    `BSP_ASSERT(QuotaLineReturnHeld, LineCountW'(line_ret[f]) <= line_used_q[f])
    `BSP_ASSERT(QuotaTagHeldInUse, tag_held_q[f] <= tag_used_q[f])
    `BSP_ASSERT(QuotaLineHeldInUse, line_held_q[f] <= line_used_q[f])
  end
`endif

endmodule
