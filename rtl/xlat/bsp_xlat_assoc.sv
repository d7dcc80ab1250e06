// Fully associative translation cache

`include "bsp_assert.svh"

module bsp_xlat_assoc
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
#(
    parameter int unsigned Entries = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup: key in the first stage, entry two cycles later (a fine entry wins)
    input  func_t                        lookup_func_i,
    input  logic         [AssocTagW-1:0] lookup_tag_i,
    output logic                         hit_o,
    output assoc_entry_t                 entry_o,

    // Fill from a walker
    input logic                      fill_valid_i,
    input assoc_fill_t               fill_i,
    input cap_t        [NumFunc-1:0] cap_i,
    input func_mask_t                epoch_i,

    // Invalidation pass
    input logic       clear_i,
    input inv_scope_t scope_i
);

  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned CountW = $clog2(Entries + 1);

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    func_t func;
    logic coarse;
    logic [AssocTagW-1:0] tag;
  } assoc_key_t;

  typedef struct packed {
    ppn_t ppn;
    logic read;
    logic write;
  } assoc_data_t;

  assoc_key_t [Entries-1:0] key_q;
  entry_mask_t valid_q;
  entry_mask_t changed_q;
  index_t pointer_q;

  entry_mask_t fine_match_q, coarse_match_q;
  func_t p2_func_q, p3_func_q;
  logic hit_q;
  assoc_key_t hit_key_q;
  assoc_data_t hit_data;

  logic f2_valid_q, f2_stale_q;
  assoc_fill_t f2_fill_q;
  entry_mask_t f2_present_q, f2_own_q, f2_free_q;
  logic [CountW-1:0] f2_own_count_q;
  cap_t f2_cap_q;
  logic last_valid_q;
  index_t last_index_q;
  assoc_key_t last_key_q;

  assoc_key_t fill_key, f2_key;
  assoc_data_t f2_data;
  entry_mask_t fine_match, coarse_match, fine_live, coarse_live;
  entry_mask_t present, own, free;
  entry_mask_t own_now, free_now, clear_hits, write_mask, after_pointer;
  logic present_now, drop, at_cap, write;
  logic [CountW-1:0] own_count, classify_count;
  index_t victim, own_pick, own_pick_after, free_pick, fine_pick, coarse_pick, hit_pick;
  logic own_after_any;

  assign fill_key = '{
          func: fill_i.entry.func,
          coarse: fill_i.entry.coarse,
          tag: fill_i.entry.tag
      };
  assign f2_key = '{
          func: f2_fill_q.entry.func,
          coarse: f2_fill_q.entry.coarse,
          tag: f2_fill_q.entry.tag
      };
  assign f2_data = '{
          ppn: f2_fill_q.entry.ppn,
          read: f2_fill_q.entry.read,
          write: f2_fill_q.entry.write
      };

  // Compare every key
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      fine_match[e] = valid_q[e] && !key_q[e].coarse && key_q[e].func == lookup_func_i
                   && key_q[e].tag == lookup_tag_i;
      coarse_match[e] = valid_q[e] && key_q[e].coarse && key_q[e].func == lookup_func_i
                     && key_q[e].tag[AssocTagW-1:LevelIndexW]
                        == lookup_tag_i[AssocTagW-1:LevelIndexW];
    end
  end

  // Pick the hit, skipping entries changed since the compare
  assign fine_live   = fine_match_q & ~changed_q;
  assign coarse_live = coarse_match_q & ~changed_q;

  always_comb begin
    fine_pick   = '0;
    coarse_pick = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (fine_live[e]) fine_pick = index_t'(e);
      if (coarse_live[e]) coarse_pick = index_t'(e);
    end
    hit_pick = (fine_live != '0) ? fine_pick : coarse_pick;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_match_q <= '0;
      coarse_match_q <= '0;
      p2_func_q <= '0;
      p3_func_q <= '0;
      hit_q <= 1'b0;
      hit_key_q <= '0;
    end else begin
      fine_match_q <= fine_match;
      coarse_match_q <= coarse_match;
      p2_func_q <= lookup_func_i;
      p3_func_q <= p2_func_q;
      hit_q <= (fine_live | coarse_live) != '0;
      hit_key_q <= key_q[hit_pick];
    end
  end

  // Keep entry data in a RAM, read with the picked index
  bsp_ram_1r1w #(
      .Width($bits(assoc_data_t)),
      .Depth(Entries)
  ) u_data (
      .clk_i,
      .rd_en_i  (1'b1),
      .rd_addr_i(hit_pick),
      .rd_data_o(hit_data),
      .wr_en_i  (write),
      .wr_addr_i(victim),
      .wr_data_i(f2_data)
  );

  // Classify entries for a fill
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      present[e] = valid_q[e] && key_q[e] == fill_key;
      own[e] = valid_q[e] && key_q[e].func == fill_key.func;
      free[e] = !valid_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_stale_q <= 1'b0;
      f2_fill_q <= '0;
      f2_present_q <= '0;
      f2_own_q <= '0;
      f2_free_q <= '0;
      f2_own_count_q <= '0;
      f2_cap_q <= '0;
    end else begin
      f2_valid_q <= fill_valid_i;
      f2_stale_q <= clear_i && scope_i.mask[fill_key.func];
      f2_fill_q <= fill_i;
      f2_present_q <= present;
      f2_own_q <= own;
      f2_free_q <= free;
      f2_own_count_q <= classify_count;
      f2_cap_q <= cap_i[fill_key.func];
    end
  end

  // Account for the write made while the fill was classified
  always_comb begin
    own_now = f2_own_q;
    free_now = f2_free_q;
    present_now = f2_present_q != '0;
    if (last_valid_q) begin
      own_now[last_index_q]  = last_key_q.func == f2_key.func;
      free_now[last_index_q] = 1'b0;
      if (last_key_q == f2_key) present_now = 1'b1;
    end
  end

  // Count own entries while classifying and correct the count for the write made since. A count
  // of all entries after that write would not fit the cycle together with the victim choice.
  always_comb begin
    classify_count = '0;
    for (int unsigned e = 0; e < Entries; e++) classify_count += CountW'(own[e]);
  end

  assign own_count = f2_own_count_q
                   - CountW'(last_valid_q && f2_own_q[last_index_q])
                   + CountW'(last_valid_q && last_key_q.func == f2_key.func);

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) after_pointer[e] = index_t'(e) >= pointer_q;
  end

  always_comb begin
    own_pick = '0;
    own_pick_after = '0;
    free_pick = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (own_now[e]) own_pick = index_t'(e);
      if (own_now[e] && after_pointer[e]) own_pick_after = index_t'(e);
      if (free_now[e]) free_pick = index_t'(e);
    end
    own_after_any = (own_now & after_pointer) != '0;
  end

  // Choose the victim; a function at its cap replaces one of its own entries
  assign at_cap = f2_cap_q != '0 && own_count >= CountW'(f2_cap_q);
  assign drop = f2_stale_q || (clear_i && scope_i.mask[f2_key.func])
             || epoch_i[f2_key.func] != f2_fill_q.epoch;
  assign write = f2_valid_q && !drop && !present_now && (!at_cap || own_now != '0);

  always_comb begin
    if (at_cap) victim = own_after_any ? own_pick_after : own_pick;
    else if (free_now != '0) victim = free_pick;
    else victim = pointer_q;
  end

  // Clear entries in scope
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      clear_hits[e] = clear_i && valid_q[e] &&
          assoc_in_scope(scope_i, key_q[e].func, key_q[e].coarse, key_q[e].tag);
    end
  end

  assign write_mask = write ? entry_mask_t'(1) << victim : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      valid_q <= '0;
      changed_q <= '0;
      pointer_q <= '0;
      last_valid_q <= 1'b0;
      last_index_q <= '0;
      last_key_q <= '0;
    end else begin
      if (write) key_q[victim] <= f2_key;
      valid_q   <= (valid_q & ~clear_hits) | write_mask;
      changed_q <= clear_hits | write_mask;
      if (write) pointer_q <= victim + 1'b1;
      last_valid_q <= write;
      last_index_q <= victim;
      last_key_q   <= f2_key;
    end
  end

  assign hit_o = hit_q;
  assign entry_o = '{
          func: hit_key_q.func,
          coarse: hit_key_q.coarse,
          tag: hit_key_q.tag,
          ppn: hit_data.ppn,
          read: hit_data.read,
          write: hit_data.write
      };

`ifndef SYNTHESIS
  `BSP_ASSERT(AssocHitOwnFunc, hit_q |-> hit_key_q.func == p3_func_q)
  `BSP_ASSERT(AssocNoStaleFill, write |-> !f2_stale_q && epoch_i[f2_key.func] == f2_fill_q.epoch)
  `BSP_ASSERT(AssocCapKept, write && at_cap |-> own_now[victim])
  `BSP_ASSERT(AssocOneKey, fill_valid_i |-> $countones(present) <= 1)
  `BSP_ASSERT(AssocOwnCount, f2_valid_q |-> own_count == CountW'($countones(own_now)))
`endif

endmodule
