// Descriptor slot pool and quotas

`include "bsp_assert.svh"

module bsp_queue_slots
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Quota changes
    input logic         reserve_valid_i,
    input quota_event_t reserve_i,
    input logic         unreserve_valid_i,
    input quota_event_t unreserve_i,
    input logic         free_valid_i,
    input slot_t        free_slot_i,
    input func_t        free_func_i,

    // Allocation
    output logic  alloc_valid_o,
    output slot_t alloc_slot_o,
    input  logic  alloc_take_i,
    input  func_t alloc_func_i,

    // Room per function
    output logic       [NumFunc-1:0][DescCountW-1:0] avail_o,
    output logic       [NumFunc-1:0][SlotCountW-1:0] allow_o,
    output func_mask_t                               busy_o,

    // Functions with queued or held work
    input func_mask_t work_i,

    // Release of functions in teardown
    input  func_mask_t               func_teardown_i,
    input  func_mask_t               hold_i,
    input  logic       [NumSlot-1:0] keep_i,
    output logic       [NumSlot-1:0] closing_o,
    output func_mask_t               release_o
);

  localparam int unsigned GroupW = (NumSlot < 64) ? NumSlot : 64;
  localparam int unsigned NumGroup = NumSlot / GroupW;
  localparam int unsigned GroupIdxW = $clog2(GroupW);
  localparam int unsigned GroupSelW = (NumGroup > 1) ? $clog2(NumGroup) : 1;
  localparam int unsigned SharedW = $clog2(NumSlot + 1);
  localparam int unsigned EventW = $bits(quota_event_t);
  localparam int unsigned SlotReserve = SlotShared / 8;
  localparam int unsigned BusyW = $clog2(NumFunc + 1);
  localparam int unsigned AllowW = SharedW + 1;
  localparam int unsigned CountGroupW = (NumFunc < 8) ? NumFunc : 8;
  localparam int unsigned NumCountGroup = NumFunc / CountGroupW;
  localparam int unsigned GroupCountW = $clog2(CountGroupW + 1);
  localparam int unsigned ClimbW = 4;

  // Free bitmap and its per-group summary
  logic [NumSlot-1:0] free_q, free_d;
  logic [NumGroup-1:0] group_any_q;
  logic [NumGroup-1:0][GroupIdxW-1:0] group_first_q;
  logic [GroupSelW-1:0] group_sel;

  // Quota counters
  logic [NumFunc-1:0][SlotCountW-1:0] used_q;
  logic [SharedW-1:0] shared_q;
  func_mask_t working;
  logic [NumCountGroup-1:0][GroupCountW-1:0] group_count_q;
  logic [BusyW-1:0] busy_sum, busy_count_q, busy_last_q;
  logic busy_rise_q;
  logic [SlotCountW-1:0] target_q, limit_q;
  logic [ClimbW-1:0] climb_q;
  logic unreserve_out_valid, free_out_valid, unreserve_pop, free_pop;
  quota_event_t unreserve_out, free_in, free_out;
  logic apply;
  func_t apply_func;
  logic apply_add;
  logic [DescCountW-1:0] apply_count;
  logic [SlotCountW-1:0] used_old, used_new;
  logic [SharedW-1:0] shared_room;
  logic [NumFunc-1:0][SlotCountW:0] guaranteed, own_room, room;
  logic [NumFunc-1:0][AllowW-1:0] allow;
  logic [NumFunc-1:0][SlotCountW-1:0] half_room;
  logic [SharedW-1:0] spare;
  logic unreserve_room, free_room;
  logic  [SharedW-1:0] shared_next;

  // Owners and the release sweep
  func_t [NumSlot-1:0] owner_q;
  logic [NumSlot-1:0] alloc_hit, closing_q, sweep_match_q, sweep_held;
  func_mask_t teardown_q, teardown_last_q, sweep_want;
  logic sweep_pick_valid, sweep_valid_q, sweep_mark, sweep_fresh, sweep_ready, sweep_quiet;
  logic sweep_stay, release_now, release_q;
  logic [FuncW-1:0] sweep_pick, sweep_pointer_q;
  func_t sweep_func_q, sweep_next;

  function automatic logic [SlotCountW-1:0] excess(logic [SlotCountW-1:0] used);
    return (used > SlotCountW'(SlotMinPerFunc)) ? used - SlotCountW'(SlotMinPerFunc) : '0;
  endfunction

  function automatic logic [NumFunc:0][SlotCountW-1:0] limit_table();
    logic [NumFunc:0][SlotCountW-1:0] table_out;
    for (int unsigned busy = 0; busy <= NumFunc; busy++) begin
      int unsigned part = (busy > 1) ? SlotShared / busy : SlotShared;
      table_out[busy] = (SlotMinPerFunc + part < SlotMaxPerFunc)
                        ? SlotCountW'(SlotMinPerFunc + part) : SlotCountW'(SlotMaxPerFunc);
    end
    return table_out;
  endfunction

  localparam logic [NumFunc:0][SlotCountW-1:0] LimitTable = limit_table();
  localparam logic [SlotCountW-1:0] LimitFloor = LimitTable[NumFunc];

  // Update the free bitmap
  always_comb begin
    free_d = free_q;
    if (release_q) free_d = free_d | sweep_match_q;
    if (alloc_take_i) free_d[alloc_slot_o] = 1'b0;
    if (free_valid_i) free_d[free_slot_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      group_any_q <= '1;
      group_first_q <= '0;
    end else begin
      free_q <= free_d;
      for (int g = 0; g < NumGroup; g++) begin
        group_any_q[g]   <= |free_d[g*GroupW+:GroupW];
        group_first_q[g] <= '0;
        for (int i = GroupW - 1; i >= 0; i--) begin
          if (free_d[g*GroupW+i]) group_first_q[g] <= GroupIdxW'(i);
        end
      end
    end
  end

  // Offer the lowest free slot
  always_comb begin
    group_sel = '0;
    for (int g = NumGroup - 1; g >= 0; g--) begin
      if (group_any_q[g]) group_sel = GroupSelW'(g);
    end
  end

  assign alloc_valid_o = |group_any_q;
  assign alloc_slot_o = slot_t'(group_sel * GroupW) + slot_t'(group_first_q[group_sel]);

  // Queue returns so that a reservation is never delayed
  assign free_in = '{func: free_func_i, count: DescCountW'(1)};

  bsp_fifo #(
      .Width(EventW),
      .Depth(4)
  ) u_unreserve_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (unreserve_valid_i),
      .in_ready_o (unreserve_room),
      .in_data_i  (unreserve_i),
      .out_valid_o(unreserve_out_valid),
      .out_ready_i(unreserve_pop),
      .out_data_o (unreserve_out),
      .count_o    ()
  );

  bsp_fifo #(
      .Width(EventW),
      .Depth(4)
  ) u_free_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (free_valid_i),
      .in_ready_o (free_room),
      .in_data_i  (free_in),
      .out_valid_o(free_out_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_out),
      .count_o    ()
  );

  // Apply one quota change per cycle
  always_comb begin
    unreserve_pop = 1'b0;
    free_pop = 1'b0;
    apply = 1'b1;
    apply_add = 1'b0;
    apply_func = free_out.func;
    apply_count = free_out.count;
    if (reserve_valid_i) begin
      apply_add   = 1'b1;
      apply_func  = reserve_i.func;
      apply_count = reserve_i.count;
    end else if (unreserve_out_valid) begin
      unreserve_pop = 1'b1;
      apply_func = unreserve_out.func;
      apply_count = unreserve_out.count;
    end else if (free_out_valid) begin
      free_pop = 1'b1;
    end else begin
      apply = 1'b0;
    end
    used_old = used_q[apply_func];
    used_new = apply_add ? used_old + SlotCountW'(apply_count)
                         : used_old - SlotCountW'(apply_count);
  end

  // Return the whole quota of a released function
  always_comb begin
    shared_next = shared_q;
    if (apply) shared_next = shared_next + SharedW'(excess(used_new)) - SharedW'(excess(used_old));
    if (release_q) shared_next = shared_next - SharedW'(excess(used_q[sweep_func_q]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      shared_q <= '0;
    end else begin
      if (apply) used_q[apply_func] <= used_new;
      if (release_q) used_q[sweep_func_q] <= '0;
      shared_q <= shared_next;
    end
  end

  // Record the owner of each slot
  always_comb begin
    for (int s = 0; s < NumSlot; s++) alloc_hit[s] = alloc_take_i && alloc_slot_o == slot_t'(s);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q   <= '0;
      closing_q <= '0;
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        if (sweep_mark && sweep_held[s]) closing_q[s] <= 1'b1;
        if (alloc_hit[s]) begin
          owner_q[s]   <= alloc_func_i;
          closing_q[s] <= 1'b0;
        end
      end
    end
  end

  // Visit functions in teardown in turn
  // A function is visited only from its third cycle of teardown, when a fetch granted just
  // before the teardown has reached the fetch count that hold_i reports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_q <= '0;
      teardown_last_q <= '0;
    end else begin
      teardown_q <= func_teardown_i;
      teardown_last_q <= teardown_q;
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      sweep_want[f] = func_teardown_i[f] && teardown_q[f] && teardown_last_q[f] && used_q[f] != '0;
    end
  end

  bsp_rr_arb #(
      .NumReq(NumFunc)
  ) u_sweep_rr (
      .clk_i,
      .rst_ni,
      .req_i  (sweep_want),
      .ptr_i  (sweep_pointer_q),
      .valid_o(sweep_pick_valid),
      .grant_o(),
      .index_o(sweep_pick)
  );

  // Close the held slots of the visited function, then release them together
  // Closed slots are no longer started by retirement. The release waits until every held slot
  // is closed, none is retiring or has requests in flight, and no quota change is queued, so
  // no later event can name a released slot.
  assign sweep_held = sweep_match_q & ~free_q;

  always_comb begin
    sweep_mark = sweep_valid_q && !release_q && func_teardown_i[sweep_func_q];
    sweep_fresh = sweep_mark && (sweep_held & ~closing_q) != '0;
    sweep_ready = sweep_mark && !sweep_fresh && !hold_i[sweep_func_q]
                  && (sweep_held & keep_i) == '0;
    sweep_quiet = !unreserve_out_valid && !free_out_valid && !(apply && apply_func == sweep_func_q);
    release_now = sweep_ready && sweep_quiet;
    sweep_stay = sweep_fresh || (sweep_ready && !sweep_quiet);
    sweep_next = sweep_stay ? sweep_func_q : func_t'(sweep_pick);
  end

  // Stay on a function after closing its slots and while quota changes drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_valid_q <= 1'b0;
      sweep_func_q <= '0;
      sweep_match_q <= '0;
      sweep_pointer_q <= '0;
      release_q <= 1'b0;
    end else begin
      release_q <= release_now;
      if (release_now) begin
        sweep_match_q <= sweep_held;
      end else begin
        for (int s = 0; s < NumSlot; s++) begin
          sweep_match_q[s] <= (alloc_hit[s] ? alloc_func_i : owner_q[s]) == sweep_next;
        end
        if (!sweep_stay) begin
          sweep_valid_q <= sweep_pick_valid;
          sweep_func_q  <= func_t'(sweep_pick);
          if (sweep_pick_valid) sweep_pointer_q <= sweep_pick + 1'b1;
        end
      end
    end
  end

  assign closing_o = closing_q;

  always_comb begin
    release_o = '0;
    if (release_q) release_o[sweep_func_q] = 1'b1;
  end

  // Count functions with work
  always_comb begin
    for (int f = 0; f < NumFunc; f++) working[f] = work_i[f] || used_q[f] != '0;
    busy_sum = '0;
    for (int g = 0; g < NumCountGroup; g++) busy_sum = busy_sum + BusyW'(group_count_q[g]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_count_q <= '0;
      busy_count_q  <= '0;
      busy_last_q   <= '0;
    end else begin
      for (int g = 0; g < NumCountGroup; g++) begin
        group_count_q[g] <= GroupCountW'($countones(working[g*CountGroupW+:CountGroupW]));
      end
      busy_count_q <= busy_sum;
      busy_last_q  <= busy_count_q;
    end
  end

  // Divide the shared slots evenly between functions with work
  // A function above a lowered limit keeps its slots until they retire and takes no more. When
  // more functions start work, the limit falls to the all-busy value and climbs back one slot
  // every 16 cycles, so functions that ring first cannot fill the pool before the rest ring.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_rise_q <= 1'b0;
      target_q <= LimitFloor;
      limit_q <= LimitFloor;
      climb_q <= '0;
    end else begin
      busy_rise_q <= busy_count_q > busy_last_q;
      target_q <= LimitTable[busy_count_q];
      climb_q <= climb_q + 1'b1;
      if (busy_rise_q) limit_q <= LimitFloor;
      else if (target_q < limit_q) limit_q <= target_q;
      else if (target_q > limit_q && climb_q == '0) limit_q <= limit_q + 1'b1;
    end
  end

  // Work out how many more slots each function may reserve
  always_comb begin
    shared_room = SharedW'(SlotShared) - shared_q;
    for (int f = 0; f < NumFunc; f++) begin
      guaranteed[f] = (used_q[f] < SlotCountW'(SlotMinPerFunc))
                      ? (SlotCountW + 1)'(SlotMinPerFunc) - {1'b0, used_q[f]} : '0;
      if (used_q[f] < SlotCountW'(SlotMinPerFunc))
        own_room[f] = {1'b0, limit_q} - (SlotCountW + 1)'(SlotMinPerFunc);
      else if (used_q[f] < limit_q) own_room[f] = {1'b0, limit_q} - {1'b0, used_q[f]};
      else own_room[f] = '0;
      if (32'(shared_room) < 32'(own_room[f])) own_room[f] = (SlotCountW + 1)'(shared_room);
      room[f] = guaranteed[f] + own_room[f];
      half_room[f] = SlotCountW'((room[f] + (SlotCountW + 1)'(1)) >> 1);
    end
  end

  // Size the split between a function's queues
  // Leave the last SlotReserve shared slots out of the split. While the pool is short, queues
  // that hold their part stop growing, so a queue that has just retired a descriptor can refill.
  always_comb begin
    spare = (shared_q < SharedW'(SlotShared - SlotReserve))
            ? SharedW'(SlotShared - SlotReserve) - shared_q : '0;
    for (int f = 0; f < NumFunc; f++) begin
      allow[f] = (used_q[f] > SlotCountW'(SlotMinPerFunc)) ? AllowW'(used_q[f])
                                                           : AllowW'(SlotMinPerFunc);
      allow[f] = allow[f] + AllowW'(spare);
      if (allow[f] > AllowW'(limit_q)) allow[f] = AllowW'(limit_q);
    end
  end

  // Offer each fetch at most half of the room
  // A queue that starts alone would otherwise take every slot its function can get before the
  // function's other queues ring, and hold them for as long as its copies run.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_o <= '0;
      allow_o <= '0;
      busy_o  <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        avail_o[f] <= (half_room[f] > SlotCountW'(FetchMaxDesc)) ? DescCountW'(FetchMaxDesc)
                                                                : DescCountW'(half_room[f]);
        allow_o[f] <= SlotCountW'(allow[f]);
        busy_o[f] <= used_q[f] != '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Delay the working set through reset flops, because $past would reach back across a reset
  func_mask_t working_q, working_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      working_q <= '0;
      working_last_q <= '0;
    end else begin
      working_q <= working;
      working_last_q <= working_q;
    end
  end

  `BSP_ASSERT(SlotTakeFree, alloc_take_i |-> alloc_valid_o && free_q[alloc_slot_o])
  `BSP_ASSERT(SlotFreeOwned, free_valid_i |-> !free_q[free_slot_i])
  `BSP_ASSERT(SlotNotBoth, !(alloc_take_i && free_valid_i && alloc_slot_o == free_slot_i))
  `BSP_ASSERT(SlotSharedBound, shared_q <= SharedW'(SlotShared))
  `BSP_ASSERT(SlotUsedBound, apply |-> used_new <= SlotCountW'(SlotMaxPerFunc))
  `BSP_ASSERT(SlotNoUnderflow, apply && !apply_add |-> used_old >= SlotCountW'(apply_count))
  `BSP_ASSERT(SlotUnreserveRoom, unreserve_valid_i |-> unreserve_room)
  `BSP_ASSERT(SlotFreeRoom, free_valid_i |-> free_room)
  for (genvar f = 0; f < NumFunc; f++) begin : g_assert
    `BSP_ASSERT(SlotAllowBound, allow_o[f] <= SlotCountW'(SlotMaxPerFunc))
  end
  `BSP_ASSERT(SlotBusyCount, 32'(busy_count_q) == $countones(working_last_q))
  `BSP_ASSERT(SlotReleaseHeld, release_q |-> (sweep_match_q & free_q) == '0)
  `BSP_ASSERT(SlotReleaseKept, release_q |-> (sweep_match_q & keep_i) == '0)
  `BSP_ASSERT(SlotReleaseQuiet, release_q |-> !(apply && apply_func == sweep_func_q))
  `BSP_ASSERT(SlotReleaseFree, release_q |-> !(free_valid_i && sweep_match_q[free_slot_i]))
  `BSP_ASSERT(SlotLimitBound, limit_q >= LimitFloor && limit_q <= SlotCountW'(SlotMaxPerFunc))
`endif

endmodule
