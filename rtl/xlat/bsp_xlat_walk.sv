// Table walkers

`include "bsp_assert.svh"

module bsp_xlat_walk
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start from the lookup pipeline
    input logic        start_valid_i,
    input walk_start_t start_i,

    // Walker status
    output walker_mask_t                 free_o,
    output walker_mask_t                 mergeable_o,
    output walker_mask_t                 done_o,
    output walker_mask_t                 retry_o,
    output walker_mask_t                 fill_ok_o,
    output func_t        [NumWalker-1:0] func_o,
    output page_t        [NumWalker-1:0] page_o,
    output walk_result_t [NumWalker-1:0] result_o,
    input  walker_mask_t                 refs_i,

    // Epochs and invalidation marks
    input func_mask_t epoch_i,
    input func_mask_t flip_i,
    input logic       mark_i,
    input func_mask_t scope_mask_i,

    // Walk reads
    output logic      walk_valid_o,
    input  logic      walk_ready_i,
    output walk_req_t walk_o,
    input  logic      walk_cpl_valid_i,
    input  walk_cpl_t walk_cpl_i,

    // Fills
    output logic        large_fill_valid_o,
    output assoc_fill_t large_fill_o,
    output logic        upper_fill_valid_o,
    output assoc_fill_t upper_fill_o,
    output logic        leaf_fill_valid_o,
    input  logic        leaf_fill_ready_i,
    output leaf_fill_t  leaf_fill_o,
    input  logic        leaf_fill_done_i,
    input  walker_t     leaf_fill_done_walker_i
);

  localparam int unsigned GroupCountW = $clog2(NumWalker + 1);
  localparam logic [LevelIndexW-1:GroupIndexW] RegionBaseZero = '0;

  typedef enum logic [1:0] {
    WK_IDLE,
    WK_ISSUE,
    WK_WAIT,
    WK_DONE
  } walker_state_e;

  walker_state_e [NumWalker-1:0] state_q;
  func_t [NumWalker-1:0] func_q;
  // Each walker's function is also kept decoded, so the scope and epoch checks that a leaf fill
  // waits for are a masked OR instead of a 64-way mux
  func_mask_t [NumWalker-1:0] func_hot_q;
  page_t [NumWalker-1:0] page_q;
  walk_level_e [NumWalker-1:0] level_q;
  ppn_t [NumWalker-1:0] table_q;
  walker_mask_t stale_q;
  walker_mask_t epoch_q;
  walker_mask_t fill_pending_q;
  walk_result_t [NumWalker-1:0] result_q;
  walker_t issue_pointer_q;

  logic walk_valid_q;
  walk_req_t walk_q;
  logic cpl_valid_q;
  walk_cpl_t cpl_q;

  logic large_valid_q, upper_valid_q;
  assoc_fill_t large_q, upper_q;
  logic [GroupEntries-1:0] issued_q;
  logic pointer_phase_q;
  logic [PageW-1:GroupIndexW] region_base, fill_base;

  func_mask_t epoch_next;
  walker_mask_t issue_want, issue_pick, in_scope, start_load;
  walker_t issue_index;
  logic issue_load;

  walker_t cpl_walker;
  walk_level_e cpl_level;
  // A read needs the group bits of the entry index, a completion the bits within the group
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LevelIndexW-1:0] cpl_entry, issue_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GroupIndexW-1:0] cpl_index;
  pte_t cpl_pte;
  pte_t [GroupEntries-1:0] group_pte;
  logic cpl_stale, cpl_leaf, pte_reserved, pte_misaligned;
  logic cpl_done, cpl_descend, cpl_large, cpl_upper;
  walk_result_t cpl_result;

  leaf_group_t group_in, group_head;
  logic group_push, group_ready, group_valid, group_pop;
  logic [GroupCountW-1:0] group_count;
  logic [GroupEntries-1:0] group_left, group_pick;
  logic [GroupIndexW-1:0] group_pick_index;

  function automatic logic [LevelIndexW-1:0] level_index(page_t page, walk_level_e level);
    unique case (level)
      LVL_TOP: return page[PageW-1:AssocTagW];
      LVL_MIDDLE: return page[AssocTagW-1:LevelIndexW];
      default: return page[LevelIndexW-1:0];
    endcase
  endfunction

  assign epoch_next = epoch_i ^ flip_i;

  always_comb begin
    for (int unsigned w = 0; w < NumWalker; w++) begin
      issue_want[w] = state_q[w] == WK_ISSUE;
      in_scope[w]   = mark_i && state_q[w] != WK_IDLE && (scope_mask_i & func_hot_q[w]) != '0;
    end
  end

  // Pick the next walker to read, round robin
  always_comb begin
    issue_pick  = '0;
    issue_index = '0;
    for (int unsigned i = 0; i < NumWalker; i++) begin
      if (issue_pick == '0 && issue_want[walker_t'(issue_pointer_q+walker_t'(i))]) begin
        issue_index = walker_t'(issue_pointer_q + walker_t'(i));
        issue_pick[issue_index] = 1'b1;
      end
    end
  end

  assign issue_load  = issue_want != '0 && (!walk_valid_q || walk_ready_i);
  assign issue_entry = level_index(page_q[issue_index], level_q[issue_index]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_q <= '0;
      issue_pointer_q <= '0;
    end else begin
      if (issue_load) begin
        walk_valid_q <= 1'b1;
        walk_q.walker <= issue_index;
        walk_q.addr <= {table_q[issue_index], issue_entry[LevelIndexW-1:GroupIndexW]};
        issue_pointer_q <= issue_index + 1'b1;
      end else if (walk_ready_i) begin
        walk_valid_q <= 1'b0;
      end
    end
  end

  // Register each completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      cpl_valid_q <= walk_cpl_valid_i;
      if (walk_cpl_valid_i) cpl_q <= walk_cpl_i;
    end
  end

  // Decode the entry the walk needs
  assign cpl_walker = cpl_q.walker;
  assign cpl_level = level_q[cpl_walker];
  assign cpl_entry = level_index(page_q[cpl_walker], cpl_level);
  assign cpl_index = cpl_entry[GroupIndexW-1:0];
  assign group_pte = cpl_q.data;
  assign cpl_pte = group_pte[cpl_index];
  assign cpl_stale = stale_q[cpl_walker] || in_scope[cpl_walker]
                  || epoch_q[cpl_walker] != epoch_i[func_q[cpl_walker]];
  assign pte_reserved = cpl_pte.rsvd_lo != '0 || cpl_pte.rsvd_hi != '0;

  // Take every valid bottom entry as a 4 KiB leaf, because bit 3 is ignored at level 0
  assign cpl_leaf = cpl_pte.leaf || cpl_level == LVL_BOTTOM;
  assign pte_misaligned = (cpl_level == LVL_TOP && cpl_pte.ppn[AssocTagW-1:0] != '0)
                       || (cpl_level == LVL_MIDDLE && cpl_pte.ppn[LevelIndexW-1:0] != '0);

  always_comb begin
    cpl_result = '0;
    cpl_result.ppn = cpl_pte.ppn;
    cpl_result.read = cpl_pte.read;
    cpl_result.write = cpl_pte.write;
    cpl_result.size = (cpl_level == LVL_TOP) ? LEAF_1G
                    : (cpl_level == LVL_MIDDLE) ? LEAF_2M : LEAF_4K;
    cpl_done = 1'b1;
    cpl_descend = 1'b0;
    if (cpl_q.err) cpl_result.fault = XF_WALK_ERROR;
    else if (!cpl_pte.valid) cpl_result.fault = XF_INVALID;
    else if (pte_reserved) cpl_result.fault = XF_RESERVED;
    else if (cpl_leaf && pte_misaligned) cpl_result.fault = XF_MISALIGNED;
    else if (!cpl_leaf) begin
      cpl_done = 1'b0;
      cpl_descend = 1'b1;
    end
    if (cpl_stale) begin
      cpl_done = 1'b1;
      cpl_descend = 1'b0;
    end
  end

  assign cpl_large = cpl_valid_q && !cpl_stale && cpl_result.fault == XF_NONE && cpl_pte.leaf
                  && cpl_level != LVL_BOTTOM;
  assign cpl_upper = cpl_valid_q && cpl_descend;

  // Hand large leaves and table pointers to the associative caches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      large_valid_q <= 1'b0;
      upper_valid_q <= 1'b0;
      large_q <= '0;
      upper_q <= '0;
    end else begin
      large_valid_q <= cpl_large;
      upper_valid_q <= cpl_upper;
      if (cpl_valid_q) begin
        large_q.epoch <= epoch_q[cpl_walker];
        large_q.entry.func <= func_q[cpl_walker];
        large_q.entry.coarse <= cpl_level == LVL_TOP;
        large_q.entry.tag <= cpl_level == LVL_TOP
                             ? {page_q[cpl_walker][PageW-1:AssocTagW], LevelIndexW'(0)}
                             : page_q[cpl_walker][PageW-1:LevelIndexW];
        large_q.entry.ppn <= cpl_pte.ppn;
        large_q.entry.read <= cpl_pte.read;
        large_q.entry.write <= cpl_pte.write;
        upper_q.epoch <= epoch_q[cpl_walker];
        upper_q.entry.func <= func_q[cpl_walker];
        upper_q.entry.coarse <= cpl_level == LVL_TOP;
        upper_q.entry.tag <= cpl_level == LVL_TOP
                             ? {page_q[cpl_walker][PageW-1:AssocTagW], LevelIndexW'(0)}
                             : page_q[cpl_walker][PageW-1:LevelIndexW];
        upper_q.entry.ppn <= cpl_pte.ppn;
        upper_q.entry.read <= 1'b0;
        upper_q.entry.write <= 1'b0;
      end
    end
  end

  // Queue the needed leaf of a bottom-level group and the next FillAhead leaves with the pointer
  // to its table. A sequential copy has already used the leaves before the needed one, and in a
  // cache shared by 64 functions the leaves further on are mostly replaced before it gets there.
  always_comb begin
    group_in = '0;
    group_in.walker = cpl_walker;
    group_in.func = func_q[cpl_walker];
    group_in.base = page_q[cpl_walker][PageW-1:GroupIndexW];
    group_in.need = page_q[cpl_walker][GroupIndexW-1:0];
    group_in.group_set =
        leaf_set(func_q[cpl_walker], {group_in.base, GroupIndexW'(0)});
    group_in.pointer_set =
        pointer_set(func_q[cpl_walker], page_q[cpl_walker][PageW-1:LevelIndexW]);
    group_in.table_ppn = table_q[cpl_walker];
    for (int unsigned i = 0; i < GroupEntries; i++) begin
      group_in.usable[i] = group_pte[i].valid && group_pte[i].rsvd_lo == '0
                        && group_pte[i].rsvd_hi == '0 && i >= cpl_index
                        && i <= 32'(cpl_index) + FillAhead;
      group_in.ppn[i] = group_pte[i].ppn;
      group_in.read[i] = group_pte[i].read;
      group_in.write[i] = group_pte[i].write;
    end
  end

  assign group_push = cpl_valid_q && cpl_level == LVL_BOTTOM && !cpl_stale && !cpl_q.err
                   && group_in.usable != '0;

  bsp_fifo #(
      .Width($bits(leaf_group_t)),
      .Depth(NumWalker)
  ) u_group_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (group_push),
      .in_ready_o (group_ready),
      .in_data_i  (group_in),
      .out_valid_o(group_valid),
      .out_ready_i(group_pop),
      .out_data_o (group_head),
      .count_o    (group_count)
  );

  // Send the queued leaves one at a time and the table pointer last. No leaf is left to pick
  // by then, so the picked index is zero and the pointer page needs no select.
  assign group_left = group_head.usable & ~issued_q;

  always_comb begin
    group_pick = '0;
    group_pick_index = '0;
    for (int i = GroupEntries - 1; i >= 0; i--) begin
      if (group_left[i]) begin
        group_pick = '0;
        group_pick[i] = 1'b1;
        group_pick_index = GroupIndexW'(i);
      end
    end
  end

  assign region_base = {group_head.base[PageW-1:LevelIndexW], RegionBaseZero};
  assign fill_base = pointer_phase_q ? region_base : group_head.base;

  assign leaf_fill_valid_o = group_valid;
  assign leaf_fill_o = '{
          walker: group_head.walker,
          last: pointer_phase_q,
          need: !pointer_phase_q && group_pick_index == group_head.need,
          pointer: pointer_phase_q,
          func: group_head.func,
          group_set: pointer_phase_q ? group_head.pointer_set : group_head.group_set,
          page: {fill_base, group_pick_index},
          ppn: pointer_phase_q ? group_head.table_ppn : group_head.ppn[group_pick_index],
          read: !pointer_phase_q && group_head.read[group_pick_index],
          write: !pointer_phase_q && group_head.write[group_pick_index]
      };
  assign group_pop = group_valid && leaf_fill_ready_i && pointer_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      pointer_phase_q <= 1'b0;
    end else if (group_pop) begin
      issued_q <= '0;
      pointer_phase_q <= 1'b0;
    end else if (group_valid && leaf_fill_ready_i) begin
      issued_q <= issued_q | group_pick;
      if ((group_left & ~group_pick) == '0) pointer_phase_q <= 1'b1;
    end
  end

  // Load the start into an idle walker whether or not it is taken. An idle walker's fields are
  // never used, and leaving out the start decision keeps it off the path into these registers.
  always_comb begin
    for (int unsigned w = 0; w < NumWalker; w++) begin
      start_load[w] = state_q[w] == WK_IDLE && start_i.walker == walker_t'(w);
    end
  end

  // Advance each walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: WK_IDLE};
      func_q <= '0;
      func_hot_q <= '{default: func_mask_t'(1)};
      page_q <= '0;
      level_q <= '{default: LVL_TOP};
      table_q <= '0;
      stale_q <= '0;
      epoch_q <= '0;
      fill_pending_q <= '0;
      result_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalker; w++) begin
        if (in_scope[w]) stale_q[w] <= 1'b1;
        if (state_q[w] == WK_DONE && !refs_i[w] && !fill_pending_q[w]) state_q[w] <= WK_IDLE;
        if (leaf_fill_done_i && leaf_fill_done_walker_i == walker_t'(w)) begin
          fill_pending_q[w] <= 1'b0;
        end
        if (issue_load && issue_pick[w]) state_q[w] <= WK_WAIT;
        if (cpl_valid_q && cpl_walker == walker_t'(w)) begin
          if (cpl_done) begin
            state_q[w]  <= WK_DONE;
            result_q[w] <= cpl_result;
          end else begin
            state_q[w] <= WK_ISSUE;
            level_q[w] <= walk_level_e'(level_q[w] - 1'b1);
            table_q[w] <= cpl_pte.ppn;
          end
          if (group_push) fill_pending_q[w] <= 1'b1;
        end
        if (start_load[w]) begin
          func_q[w] <= start_i.func;
          func_hot_q[w] <= func_mask_t'(1) << start_i.func;
          page_q[w] <= start_i.page;
          level_q[w] <= start_i.level;
          table_q[w] <= start_i.table_ppn;
          epoch_q[w] <= start_i.epoch;
          result_q[w] <= '0;
        end
        if (start_valid_i && start_i.walker == walker_t'(w)) begin
          state_q[w] <= WK_ISSUE;
          stale_q[w] <= mark_i && scope_mask_i[start_i.func];
          fill_pending_q[w] <= 1'b0;
        end
      end
    end
  end

  // Report status. A walk answers only after its group is filled, because a copy asks for the
  // next page at once and would miss a leaf still on its way to the cache.
  always_comb begin
    for (int unsigned w = 0; w < NumWalker; w++) begin
      free_o[w] = state_q[w] == WK_IDLE;
      mergeable_o[w] = (state_q[w] == WK_ISSUE || state_q[w] == WK_WAIT) && !stale_q[w];
      done_o[w] = state_q[w] == WK_DONE && !fill_pending_q[w];
      retry_o[w] = stale_q[w] || epoch_q[w] != ((epoch_next & func_hot_q[w]) != '0);
      fill_ok_o[w] = state_q[w] != WK_IDLE && !stale_q[w] && !in_scope[w]
                  && epoch_q[w] == ((epoch_i & func_hot_q[w]) != '0);
    end
  end

  assign func_o = func_q;
  assign page_o = page_q;
  assign result_o = result_q;
  assign walk_valid_o = walk_valid_q;
  assign walk_o = walk_q;
  assign large_fill_valid_o = large_valid_q;
  assign large_fill_o = large_q;
  assign upper_fill_valid_o = upper_valid_q;
  assign upper_fill_o = upper_q;

`ifndef SYNTHESIS
  `BSP_ASSERT_STABLE(WalkReqStable, walk_valid_o, walk_ready_i, walk_o)
  `BSP_ASSERT(WalkCplExpected, walk_cpl_valid_i |-> state_q[walk_cpl_i.walker] == WK_WAIT)
  for (genvar w = 0; w < NumWalker; w++) begin : g_walker
    `BSP_ASSERT(WalkFuncHot, func_hot_q[w] == func_mask_t'(1) << func_q[w])
  end
  `BSP_ASSERT(WalkStartFree, start_valid_i |-> state_q[start_i.walker] == WK_IDLE)
  `BSP_ASSERT(WalkGroupRoom, group_push |-> group_ready)
  `BSP_ASSERT(WalkStaleNoFill, (large_valid_q || upper_valid_q) |-> $past(!cpl_stale))
  `BSP_ASSERT(WalkGroupCount, group_count <= GroupCountW'(NumWalker))
  `BSP_ASSERT(WalkPointerLast, group_valid && pointer_phase_q |-> group_left == '0)
`endif

endmodule
