// Translation unit types

package bsp_xlat_pkg;

  import bsp_pkg::*;

  // Sizes
  localparam int unsigned PageW = IovaW - PageShift;
  localparam int unsigned PpnW = PhysAddrW - PageShift;
  localparam int unsigned SetW = $clog2(Leaf4kSets);
  localparam int unsigned WayW = $clog2(Leaf4kWays);
  localparam int unsigned VtagW = PageW - SetW;
  localparam int unsigned LevelIndexW = 9;
  localparam int unsigned AssocTagW = 2 * LevelIndexW;
  localparam int unsigned CapW = 8;
  localparam int unsigned NumLookupSlot = 32;
  localparam int unsigned LookupSlotW = $clog2(NumLookupSlot);
  localparam int unsigned LeafCountW = $clog2(Leaf4kSets * Leaf4kWays + 1);
  localparam int unsigned GroupEntries = 8;
  localparam int unsigned GroupIndexW = $clog2(GroupEntries);
  localparam int unsigned FillAhead = 3;
  localparam int unsigned RegionW = PageW - LevelIndexW;

  // Walk tags. A walk moves its flow's tag up by WalkUnit over the weight, and 3,360 divides
  // exactly by every weight from 1 to 8. Live tags stay well within 2**(WalkTagW-1) of each other
  // because tags far behind the virtual time are pulled up to it.
  localparam int unsigned WalkUnit = 3360;
  localparam int unsigned WalkLeadW = $clog2(WalkUnit + 1);
  localparam int unsigned WalkTagW = 21;

  // Set bits flipped by each function bit, one SetW-bit column per bit, chosen by
  // scripts/leaf_set_spread.py. Functions whose pages lie at the same address, or at addresses
  // that step by a power of two from one function to the next, then get distinct sets.
  localparam logic [FuncW*SetW-1:0] FuncSpread =
      SetW == 7 && FuncW == 6 ? (FuncW * SetW)'({7'd85, 7'd112, 7'd91, 7'd38, 7'd34, 7'd62})
                              : (FuncW * SetW)'({3'd7, 3'd5});

  typedef logic [PageW-1:0] page_t;
  typedef logic [PpnW-1:0] ppn_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [VtagW-1:0] vtag_t;
  typedef logic [CapW-1:0] cap_t;
  typedef logic [LookupSlotW-1:0] lookup_slot_t;
  typedef logic [NumWalker-1:0] walker_mask_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [WalkTagW-1:0] walk_tag_t;

  // Per-function translation control (MfXlatCtrl)
  typedef struct packed {
    cap_t cap_upper;
    cap_t cap_large;
    cap_t cap_leaf;
    logic bypass;
  } xlat_ctrl_t;

  // Queued PF invalidation command
  typedef struct packed {
    inv_scope_e scope;
    func_t func;
    logic [15:0] pages_minus_one;
    page_t first;
  } inv_cmd_t;

  // Functions and pages touched by an invalidation
  typedef struct packed {
    func_mask_t mask;
    logic range;
    page_t first;
    page_t last;
  } inv_scope_t;

  // Walk levels, top first
  typedef enum logic [1:0] {
    LVL_BOTTOM = 2'd0,
    LVL_MIDDLE = 2'd1,
    LVL_TOP = 2'd2
  } walk_level_e;

  // Large leaf or table pointer; coarse entries are keyed by IOVA [38:30], fine ones by [38:21]
  typedef struct packed {
    func_t func;
    logic coarse;
    logic [AssocTagW-1:0] tag;
    ppn_t ppn;
    logic read;
    logic write;
  } assoc_entry_t;

  typedef struct packed {
    logic epoch;
    assoc_entry_t entry;
  } assoc_fill_t;

  // 4 KiB leaf as stored in one way, or a pointer to the bottom table of a 2 MiB region, kept
  // under the region's first page and placed by pointer_set
  typedef struct packed {
    func_t func;
    logic  pointer;
    vtag_t vtag;
    ppn_t  ppn;
    logic  read;
    logic  write;
  } leaf_entry_t;

  // One 4 KiB fill taken from a bottom-level group
  typedef struct packed {
    walker_t walker;
    logic last;
    logic need;
    logic pointer;
    func_t func;
    set_t group_set;
    page_t page;
    ppn_t ppn;
    logic read;
    logic write;
  } leaf_fill_t;

  // Bottom-level group waiting to be filled
  typedef struct packed {
    walker_t walker;
    func_t func;
    logic [PageW-1:GroupIndexW] base;
    logic [GroupIndexW-1:0] need;
    set_t group_set;
    set_t pointer_set;
    ppn_t table_ppn;
    logic [GroupEntries-1:0] usable;
    ppn_t [GroupEntries-1:0] ppn;
    logic [GroupEntries-1:0] read;
    logic [GroupEntries-1:0] write;
  } leaf_group_t;

  // Walker start, chosen by the lookup pipeline
  typedef struct packed {
    walker_t walker;
    func_t func;
    page_t page;
    walk_level_e level;
    ppn_t table_ppn;
    logic epoch;
  } walk_start_t;

  // Outcome of a finished walk
  typedef struct packed {
    xlat_fault_e fault;
    leaf_size_e size;
    ppn_t ppn;
    logic read;
    logic write;
  } walk_result_t;

  // Fold a page or region number into a set, SetW bits at a time
  function automatic set_t fold_set(page_t value);
    set_t folded = '0;
    for (int unsigned bit_index = 0; bit_index < PageW; bit_index += SetW) begin
      folded ^= set_t'(value >> bit_index);
    end
    return folded;
  endfunction

  function automatic set_t func_spread(func_t func);
    set_t spread = '0;
    for (int unsigned i = 0; i < FuncW; i++) begin
      if (func[i]) spread ^= FuncSpread[i*SetW+:SetW];
    end
    return spread;
  endfunction

  // Place a 4 KiB leaf in a set. The page bits within a group only flip set bits, so the leaves
  // of a group share one set base.
  function automatic set_t leaf_set(func_t func, page_t page);
    return fold_set(page) ^ func_spread(func);
  endfunction

  // Place a table pointer by its region number. The top set bit is flipped, so a pointer never
  // takes the set of its region's first leaf.
  function automatic set_t pointer_set(func_t func, logic [RegionW-1:0] region);
    return fold_set(page_t'(region)) ^ func_spread(func) ^ (set_t'(1) << (SetW - 1));
  endfunction

  // Recover the page of a cached leaf from its set, tag and function. A pointer's page bits
  // below the tag are zero.
  function automatic page_t leaf_page(set_t set, func_t func, logic pointer, vtag_t vtag);
    if (pointer) return {vtag, SetW'(0)};
    return {vtag, set ^ func_spread(func) ^ fold_set({vtag, SetW'(0)})};
  endfunction

  // Test an associative entry against an invalidation scope. A coarse entry is compared as the
  // span of fine tags it covers, so both kinds share one pair of comparators.
  function automatic logic assoc_in_scope(inv_scope_t scope, func_t func, logic coarse,
                                          logic [AssocTagW-1:0] tag);
    logic [AssocTagW-1:0] low, high;
    logic overlap;
    low = coarse ? {tag[AssocTagW-1:LevelIndexW], LevelIndexW'(0)} : tag;
    high = coarse ? {tag[AssocTagW-1:LevelIndexW], {LevelIndexW{1'b1}}} : tag;
    overlap = high >= scope.first[PageW-1:LevelIndexW] && low <= scope.last[PageW-1:LevelIndexW];
    return scope.mask[func] && (!scope.range || overlap);
  endfunction

  // Walk tag step of every weight, rounded; a weight of 0 counts as 1
  function automatic logic [(1<<WeightW)-1:0][WalkLeadW-1:0] walk_steps();
    logic [(1<<WeightW)-1:0][WalkLeadW-1:0] steps;
    for (int unsigned weight = 0; weight < (1 << WeightW); weight++) begin
      int unsigned divisor = weight == 0 ? 1 : weight;
      steps[weight] = WalkLeadW'((WalkUnit + divisor / 2) / divisor);
    end
    return steps;
  endfunction

  localparam logic [(1<<WeightW)-1:0][WalkLeadW-1:0] WalkStep = walk_steps();

  // Pick the first set bit at or after start, wrapping
  function automatic logic [GroupEntries-1:0] pick_rotated(logic [GroupEntries-1:0] bits,
                                                           logic [GroupIndexW-1:0] start);
    logic [GroupEntries-1:0] result;
    logic [GroupIndexW-1:0] index;
    logic found;
    result = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < GroupEntries; i++) begin
      index = start + GroupIndexW'(i);
      if (bits[index] && !found) begin
        result[index] = 1'b1;
        found = 1'b1;
      end
    end
    return result;
  endfunction

endpackage
