// 4 KiB leaf cache

`include "bsp_assert.svh"

module bsp_xlat_leaf
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // First stage: read the set
    input logic  read_i,
    input set_t  set_i,
    input func_t func_i,
    input logic  pointer_i,
    input vtag_t vtag_i,

    // Third stage: result and commit
    output logic        hit_o,
    output leaf_entry_t hit_entry_o,
    input  logic        touch_i,
    input  logic        fill_i,
    input  logic        fill_need_i,
    input  ppn_t        fill_ppn_i,
    input  logic        fill_read_i,
    input  logic        fill_write_i,
    input  logic        sweep_i,
    input  inv_scope_t  scope_i,

    input cap_t [NumFunc-1:0] cap_i
);

  localparam int unsigned RemovedW = $clog2(Leaf4kWays + 1);

  typedef logic [Leaf4kWays-1:0] way_mask_t;
  typedef logic [WayW-1:0] way_t;

  logic [Leaf4kSets-1:0][Leaf4kWays-1:0] valid_q;
  logic [Leaf4kSets-1:0][Leaf4kWays-1:0] used_q;
  logic [Leaf4kSets-1:0][Leaf4kWays-1:0] recent_q;
  logic [Leaf4kSets-1:0][Leaf4kWays-1:0] reused_q;
  logic [NumFunc-1:0][LeafCountW-1:0] count_q;
  logic [NumFunc-1:0][LeafCountW-1:0] count_d;
  logic [NumFunc-1:0][Leaf4kWays-1:0] removed_by_func;
  logic [NumFunc-1:0][RemovedW-1:0] removed_count;
  func_mask_t at_cap_q;
  way_t rotate_q;

  logic p2_read_q;
  set_t p2_set_q;
  func_t p2_func_q;
  logic p2_pointer_q;
  vtag_t p2_vtag_q;
  way_mask_t p2_valid_q, p2_used_q, p2_recent_q, p2_reused_q;

  logic  p3_read_q;
  set_t  p3_set_q;
  func_t p3_func_q;
  logic  p3_pointer_q;
  vtag_t p3_vtag_q;
  way_mask_t p3_valid_q, p3_used_q, p3_recent_q, p3_reused_q, p3_hit_q, p3_own_q, p3_clear_q;
  leaf_entry_t [Leaf4kWays-1:0] p3_way_q;

  leaf_entry_t [Leaf4kWays-1:0] way_data;
  way_mask_t hit, own, clear;
  set_t read_set, p3_set;

  way_mask_t victim_mask, hit_pick, own_pick, free_pick, stale_pick, recent_pick, waiting_pick;
  way_mask_t kept_stale_pick, kept_recent_pick;
  way_mask_t removed, stale, recent, kept_stale, kept_recent, waiting, expired;
  logic fill_write, added, age;
  leaf_entry_t fill_entry;

  assign read_set = set_i;
  assign p3_set   = p3_set_q;

  // Hold tags and data in one RAM per way
  for (genvar w = 0; w < Leaf4kWays; w++) begin : g_way
    bsp_ram_1r1w #(
        .Width($bits(leaf_entry_t)),
        .Depth(Leaf4kSets)
    ) u_ram (
        .clk_i,
        .rd_en_i  (read_i),
        .rd_addr_i(read_set),
        .rd_data_o(way_data[w]),
        .wr_en_i  (fill_write && victim_mask[w]),
        .wr_addr_i(p3_set),
        .wr_data_i(fill_entry)
    );
  end

  // Snapshot valid bits with the RAM read, so both show the same moment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_read_q <= 1'b0;
      p2_set_q <= '0;
      p2_func_q <= '0;
      p2_pointer_q <= 1'b0;
      p2_vtag_q <= '0;
      p2_valid_q <= '0;
      p2_used_q <= '0;
      p2_recent_q <= '0;
      p2_reused_q <= '0;
    end else begin
      p2_read_q <= read_i;
      p2_set_q <= read_set;
      p2_func_q <= func_i;
      p2_pointer_q <= pointer_i;
      p2_vtag_q <= vtag_i;
      p2_valid_q <= valid_q[read_set];
      p2_used_q <= used_q[read_set];
      p2_recent_q <= recent_q[read_set];
      p2_reused_q <= reused_q[read_set];
    end
  end

  // Compare tags of all ways. A pointer is cleared by a range that overlaps its region.
  always_comb begin
    for (int unsigned w = 0; w < Leaf4kWays; w++) begin
      page_t way_page, way_last;
      way_page = leaf_page(p2_set_q, way_data[w].func, way_data[w].pointer, way_data[w].vtag);
      way_last = way_data[w].pointer ? {way_page[PageW-1:LevelIndexW], {LevelIndexW{1'b1}}}
                                     : way_page;
      hit[w] = p2_valid_q[w] && way_data[w].func == p2_func_q
            && way_data[w].pointer == p2_pointer_q && way_data[w].vtag == p2_vtag_q;
      own[w] = p2_valid_q[w] && way_data[w].func == p2_func_q;
      clear[w] = p2_valid_q[w] && scope_i.mask[way_data[w].func]
              && (!scope_i.range || (way_last >= scope_i.first && way_page <= scope_i.last));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_read_q <= 1'b0;
      p3_set_q <= '0;
      p3_func_q <= '0;
      p3_pointer_q <= 1'b0;
      p3_vtag_q <= '0;
      p3_valid_q <= '0;
      p3_used_q <= '0;
      p3_recent_q <= '0;
      p3_reused_q <= '0;
      p3_hit_q <= '0;
      p3_own_q <= '0;
      p3_clear_q <= '0;
      p3_way_q <= '0;
    end else begin
      p3_read_q <= p2_read_q;
      p3_set_q <= p2_set_q;
      p3_func_q <= p2_func_q;
      p3_pointer_q <= p2_pointer_q;
      p3_vtag_q <= p2_vtag_q;
      p3_valid_q <= p2_valid_q;
      p3_used_q <= p2_used_q;
      p3_recent_q <= p2_recent_q;
      p3_reused_q <= p2_reused_q;
      p3_hit_q <= p2_read_q ? hit : '0;
      p3_own_q <= own;
      p3_clear_q <= clear;
      p3_way_q <= way_data;
    end
  end

  // Return the hit way
  always_comb begin
    hit_pick = '0;
    for (int w = Leaf4kWays - 1; w >= 0; w--) begin
      if (p3_hit_q[w]) hit_pick = way_mask_t'(1) << w;
    end
    hit_entry_o = '0;
    for (int unsigned w = 0; w < Leaf4kWays; w++) begin
      if (hit_pick[w]) hit_entry_o = p3_way_q[w];
    end
  end

  assign hit_o = p3_hit_q != '0;

  // Choose where a fill goes: its own key, else an own way at the cap, else a free way, then a
  // used way in this order: used once and not since the set last aged, used once, used again
  // and not since the set last aged, used again. A leaf still waiting for its first use goes
  // last. A sequential copy uses each data leaf once, while ring pages are used by every fetch
  // and record, so leaves used again are kept over those used once, and the leaves a group fill
  // placed ahead of a copy are kept longest.
  assign stale = p3_valid_q & p3_used_q & ~p3_recent_q & ~p3_reused_q;
  assign recent = p3_valid_q & p3_used_q & p3_recent_q & ~p3_reused_q;
  assign kept_stale = p3_valid_q & p3_used_q & ~p3_recent_q & p3_reused_q;
  assign kept_recent = p3_valid_q & p3_used_q & p3_recent_q & p3_reused_q;
  assign waiting = p3_valid_q & ~p3_used_q;
  assign own_pick = pick_rotated(p3_own_q, rotate_q);
  assign stale_pick = pick_rotated(stale, rotate_q);
  assign recent_pick = pick_rotated(recent, rotate_q);
  assign kept_stale_pick = pick_rotated(kept_stale, rotate_q);
  assign kept_recent_pick = pick_rotated(kept_recent, rotate_q);
  assign waiting_pick = pick_rotated(waiting, rotate_q);

  always_comb begin
    free_pick = '0;
    for (int w = Leaf4kWays - 1; w >= 0; w--) begin
      if (!p3_valid_q[w]) free_pick = way_mask_t'(1) << w;
    end
  end

  always_comb begin
    fill_write = fill_i;
    age = 1'b0;
    if (p3_hit_q != '0) begin
      victim_mask = hit_pick;
    end else if (at_cap_q[p3_func_q]) begin
      victim_mask = own_pick;
      fill_write  = fill_i && p3_own_q != '0;
    end else if (p3_valid_q != '1) begin
      victim_mask = free_pick;
    end else if (stale != '0) begin
      victim_mask = stale_pick;
    end else if (recent != '0) begin
      victim_mask = recent_pick;
      age = 1'b1;
    end else if (kept_stale != '0) begin
      victim_mask = kept_stale_pick;
    end else if (kept_recent != '0) begin
      victim_mask = kept_recent_pick;
      age = 1'b1;
    end else begin
      victim_mask = waiting_pick;
    end
  end

  assign fill_entry = '{
          func: p3_func_q,
          pointer: p3_pointer_q,
          vtag: p3_vtag_q,
          ppn: fill_ppn_i,
          read: fill_read_i,
          write: fill_write_i
      };

  // Update valid bits
  assign added = fill_write && p3_hit_q == '0;
  assign removed = sweep_i ? p3_clear_q : (added ? victim_mask & p3_valid_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      rotate_q <= '0;
    end else begin
      if (sweep_i) valid_q[p3_set] <= valid_q[p3_set] & ~p3_clear_q;
      else if (fill_write) valid_q[p3_set] <= valid_q[p3_set] | victim_mask;
      rotate_q <= rotate_q + 1'b1;
    end
  end

  // Track use for the victim choice. A hit marks a way used and recent, and a new leaf starts
  // recent and is used only if its walk answered the lookup that asked for it. A hit on a used
  // leaf also marks it used again. A fill that takes a recent way ages the set, and a leaf still
  // unused after a whole age then counts as used, so leaves that nobody wants do not stay. An
  // age also clears the mark of leaves not used since the age before, so a page that is no
  // longer used again falls back to the leaves used once. A pointer hit only marks the pointer
  // recent, because a pointer is wanted once for each group of its region.
  assign expired = valid_q[p3_set] & ~used_q[p3_set] & ~recent_q[p3_set];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      recent_q <= '0;
      reused_q <= '0;
    end else if (added && age) begin
      used_q[p3_set]   <= ((used_q[p3_set] | expired) & ~victim_mask)
                        | (fill_need_i ? victim_mask : '0);
      recent_q[p3_set] <= victim_mask;
      reused_q[p3_set] <= reused_q[p3_set] & recent_q[p3_set] & ~victim_mask;
    end else if (added) begin
      used_q[p3_set]   <= (used_q[p3_set] & ~victim_mask) | (fill_need_i ? victim_mask : '0);
      recent_q[p3_set] <= recent_q[p3_set] | victim_mask;
      reused_q[p3_set] <= reused_q[p3_set] & ~victim_mask;
    end else if (fill_write && fill_need_i) begin
      used_q[p3_set]   <= used_q[p3_set] | victim_mask;
      recent_q[p3_set] <= recent_q[p3_set] | victim_mask;
    end else if (touch_i && p3_hit_q != '0) begin
      used_q[p3_set]   <= used_q[p3_set] | (p3_pointer_q ? '0 : hit_pick);
      recent_q[p3_set] <= recent_q[p3_set] | hit_pick;
      reused_q[p3_set] <= reused_q[p3_set] | (p3_pointer_q ? '0 : hit_pick & used_q[p3_set]);
    end
  end

  // Count entries per function. Removed ways are decoded to their functions and counted per
  // function first, so each count takes one add instead of a chain of eight.
  always_comb begin
    for (int unsigned w = 0; w < Leaf4kWays; w++) begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        removed_by_func[f][w] = removed[w] && p3_way_q[w].func == func_t'(f);
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      removed_count[f] = '0;
      for (int unsigned w = 0; w < Leaf4kWays; w++) begin
        removed_count[f] += RemovedW'(removed_by_func[f][w]);
      end
      count_d[f] = count_q[f] + LeafCountW'(added && p3_func_q == func_t'(f))
                 - LeafCountW'(removed_count[f]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      at_cap_q <= '0;
    end else begin
      count_q <= count_d;
      for (int unsigned f = 0; f < NumFunc; f++) begin
        at_cap_q[f] <= cap_i[f] != '0 && count_d[f] >= LeafCountW'(cap_i[f]);
      end
    end
  end

`ifndef SYNTHESIS
  `BSP_ASSERT(LeafHitOwnFunc, hit_o |-> hit_entry_o.func == p3_func_q)
  `BSP_ASSERT(LeafOneHit, $countones(p3_hit_q) <= 1)
  `BSP_ASSERT(LeafReusedUsed, (reused_q[p3_set] & ~used_q[p3_set]) == '0)
  `BSP_ASSERT(LeafFillOrSweep, !(fill_i && sweep_i))
  `BSP_ASSERT(LeafTouchAlone, touch_i |-> !fill_i && !sweep_i)
  `BSP_ASSERT(LeafCommitAfterRead, (fill_i || sweep_i) |-> p3_read_q)
  `BSP_ASSERT(
      LeafCapKept,
      fill_write && at_cap_q[p3_func_q] && p3_hit_q == '0 |-> (victim_mask & p3_own_q) != '0)
`endif

endmodule
