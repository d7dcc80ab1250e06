// Translation lookup pipeline

`include "bsp_assert.svh"

module bsp_xlat_lookup
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Clients
    input  logic      [NumXlatClient-1:0] req_valid_i,
    output logic      [NumXlatClient-1:0] req_ready_o,
    input  xlat_req_t [NumXlatClient-1:0] req_i,
    output logic      [NumXlatClient-1:0] rsp_valid_o,
    output xlat_rsp_t [NumXlatClient-1:0] rsp_o,

    // Per-function settings
    input func_mask_t               teardown_i,
    input func_mask_t               bypass_i,
    input ppn_t       [NumFunc-1:0] root_i,
    input cap_t       [NumFunc-1:0] cap_leaf_i,
    input weight_t    [NumFunc-1:0] weight_i,

    // Epochs and invalidation
    input  func_mask_t epoch_i,
    input  func_mask_t flip_i,
    input  logic       mark_i,
    input  inv_scope_t scope_i,
    input  logic       sweep_valid_i,
    input  set_t       sweep_set_i,
    output logic       sweep_ready_o,
    output logic       sweep_busy_o,

    // Leaf fills from the walkers
    input  logic       leaf_fill_valid_i,
    output logic       leaf_fill_ready_o,
    input  leaf_fill_t leaf_fill_i,
    output logic       leaf_fill_done_o,
    output walker_t    leaf_fill_done_walker_o,

    // Walkers
    input  walker_mask_t                 walker_free_i,
    input  walker_mask_t                 walker_mergeable_i,
    input  walker_mask_t                 walker_done_i,
    input  walker_mask_t                 walker_retry_i,
    input  walker_mask_t                 walker_fill_ok_i,
    input  func_t        [NumWalker-1:0] walker_func_i,
    input  page_t        [NumWalker-1:0] walker_page_i,
    input  walk_result_t [NumWalker-1:0] walker_result_i,
    output walker_mask_t                 walker_refs_o,
    output logic                         start_valid_o,
    output walk_start_t                  start_o,

    // Associative caches
    output func_t                        assoc_func_o,
    output logic         [AssocTagW-1:0] assoc_tag_o,
    // Keys were compared inside the caches; only the kind and the data are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         large_hit_i,
    input  assoc_entry_t                 large_i,
    input  logic                         upper_hit_i,
    input  assoc_entry_t                 upper_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Faults
    output logic   fault_valid_o,
    output fault_t fault_o
);

  localparam int unsigned ClientW = $clog2(NumXlatClient);
  localparam walker_mask_t MsixWalkerMask = walker_mask_t'(1) << (NumWalker - 1);
  localparam int unsigned MsixSlot = NumLookupSlot - 1;
  localparam int unsigned OwedWaitW = 8;
  localparam int unsigned NumFlow = 2 * NumFunc;
  localparam int unsigned PlaceKeyW = WalkLeadW + 1;
  localparam int unsigned KeyW = PlaceKeyW + FuncW + 1;
  localparam int unsigned GroupSize = NumFlow < 8 ? NumFlow : 8;
  localparam int unsigned NumGroup = NumFlow / GroupSize;

  typedef logic [NumLookupSlot-1:0] slot_mask_t;
  typedef logic [ClientW-1:0] client_t;
  typedef logic [WalkLeadW-1:0] lead_t;
  typedef logic [PlaceKeyW-1:0] place_key_t;

  // A function's reads or writes, which share walkers by weight. The direction is the low bit,
  // so the turns among equal tags alternate between reads and writes instead of serving every
  // waiting flow of one direction before the other's.
  typedef logic [FuncW:0] flow_t;
  typedef logic [NumFlow-1:0] flow_mask_t;

  // A flow in the search for the lowest walk tag
  typedef struct packed {
    logic valid;
    logic [KeyW-1:0] key;
    flow_t flow;
  } rank_t;

  typedef enum logic [1:0] {
    OP_LOOKUP,
    OP_RESPOND,
    OP_FILL,
    OP_SWEEP
  } op_kind_e;

  typedef enum logic [2:0] {
    SL_FREE,
    SL_PIPE,
    SL_ATTACHED,
    SL_WAITING,
    SL_RESPONDING
  } slot_state_e;

  typedef struct packed {
    logic valid;
    op_kind_e kind;
    lookup_slot_t slot;
    logic no_slot;
    logic turn;
    client_t client;
    logic [XlatIdW-1:0] id;
    func_t func;
    queue_t qnum;
    host_addr_t iova;
    logic write;
    logic epoch;
    logic stale;
    logic teardown;
    logic bypass;
    walker_t walker;
    logic last;
    logic need;
    logic pointer;
    ppn_t ppn;
    logic fill_read;
    logic fill_write;
  } op_t;

  typedef struct packed {
    client_t client;
    logic [XlatIdW-1:0] id;
    func_t func;
    queue_t qnum;
    host_addr_t iova;
    logic write;
  } slot_t;

  // Slots
  slot_state_e [NumLookupSlot-1:0] slot_state_q;
  slot_mask_t slot_probe_q;
  slot_mask_t slot_teardown_q;
  walker_t [NumLookupSlot-1:0] slot_walker_q;
  slot_t [NumLookupSlot-1:0] slot_q;

  // Pipeline
  op_t p1_q, p2_q, p3_q;
  set_t p1_modify_set_q, p2_set_q;
  walker_mask_t p3_merge_q;
  walker_mask_t walker_retry_q;
  ppn_t p3_root_q;
  client_t client_pointer_q;

  // Places owed to flows refused one
  flow_mask_t owed_q, place_ok_q;
  logic [OwedWaitW-1:0] owed_wait_q;

  // Walk tags and the search for the lowest
  walk_tag_t [NumFlow-1:0] tag_q;
  walk_tag_t virtual_q;
  flow_t rotate_q, scrub_q;
  rank_t [NumGroup-1:0] turn_group_q, owed_group_q;
  place_key_t owed_key_q;
  lead_t p3_step_q;
  logic [1:0] settle_q;

  // Walker turns
  flow_t turn_flow_q;
  logic turn_valid_q;
  lookup_slot_t [NumFlow-1:0] turn_slot_q;
  logic hold_q;
  lookup_slot_t hold_slot_q;

  // Outputs
  logic [NumXlatClient-1:0] rsp_valid_q;
  xlat_rsp_t rsp_q;
  logic fault_valid_q;
  fault_t fault_q;

  slot_mask_t respond_ready, asking, prompt, in_turn, free_slot;
  lookup_slot_t respond_slot, prompt_slot, prompt_after, free_index, replay_pointer_q;
  lookup_slot_t replay_slot, turn_slot, turn_after, turn_start;
  lookup_slot_t client_slot;
  logic respond_any, prompt_any, free_any, client_slot_any, walker_any, msix_walker_any;
  flow_mask_t asking_flow;
  logic take_turn, take_hold, turn_pipe, turn_busy, turn_ready, shared_ok;
  logic slot_allowed, grant, owed_retry, owed_timeout;
  func_t client_func;
  flow_mask_t owed_next, behind;
  flow_t client_flow, p3_flow;
  lead_t [NumFlow-1:0] lead;
  rank_t [NumFlow-1:0] turn_rank, owed_rank;
  /* verilator lint_off UNUSEDSIGNAL */
  // A turn needs only the winner's flow, a place only its tag rank
  rank_t turn_best, owed_best;
  /* verilator lint_on UNUSEDSIGNAL */
  logic charge;
  walk_tag_t charge_gap, charge_tag, scrub_gap;
  walker_mask_t walker_usable;
  logic take_respond, take_sweep, take_fill, take_replay, take_client;
  client_t client_pick;
  logic client_any;
  op_t p0_op;
  func_mask_t epoch_next;
  set_t p1_hashed, p1_set, p2_set, fill_low;
  page_t p1_key;
  logic p1_modifies, p2_modifies;
  logic sweep_blocked, fill_blocked;
  walker_mask_t merge_match;

  logic leaf_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tag of a hit entry was compared in the cache
  leaf_entry_t leaf_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stale_now, teardown_now, epoch_ok, range_fault;
  walker_mask_t merge_now;
  walker_t merge_index, free_walker;
  logic upper_fine, respond, attach, wait_walker, start, probe, slot_done, slot_short;
  walker_t attach_walker;
  xlat_rsp_t rsp;
  walk_result_t result;
  logic found, found_read, found_write;
  leaf_size_e found_size;
  ppn_t found_ppn;

  assign epoch_next = epoch_i ^ flip_i;

  function automatic flow_t flow_of(func_t func, logic write);
    return {func, write};
  endfunction

  function automatic flow_mask_t flows_of(func_mask_t funcs);
    flow_mask_t flows;
    for (int unsigned f = 0; f < NumFunc; f++) flows[2*f+:2] = {2{funcs[f]}};
    return flows;
  endfunction

  function automatic xlat_leaf_t make_leaf(func_t func, leaf_size_e size,
                                           logic [HostAddrW-1:PageShift] va_page, ppn_t ppn,
                                           logic read, logic write, logic epoch);
    xlat_leaf_t leaf;
    leaf.func = func;
    leaf.size = size;
    leaf.read = read;
    leaf.write = write;
    leaf.epoch = epoch;
    leaf.va_page = va_page;
    leaf.pa_page = {{(HostAddrW - PhysAddrW) {1'b0}}, ppn};
    unique case (size)
      LEAF_2M: leaf.va_page[PageShift+LevelIndexW-1:PageShift] = '0;
      LEAF_1G: leaf.va_page[PageShift+AssocTagW-1:PageShift] = '0;
      LEAF_BYPASS: leaf.pa_page = va_page;
      default: ;
    endcase
    return leaf;
  endfunction

  // Register the walkers whose result will be discarded. A slot on one is answered with a retry
  // without waiting for the walk's table read, which teardown must not wait for.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) walker_retry_q <= '0;
    else walker_retry_q <= walker_retry_i & ~walker_free_i;
  end

  // Sort the waiting slots. A slot of a function in teardown replays without a walker, because
  // its answer is a retry and teardown must not wait for the walkers. The last walker is kept for
  // MSI-X lookups, so a message replays as soon as that walker is free.
  assign walker_any = (walker_free_i & ~MsixWalkerMask) != '0;
  assign msix_walker_any = (walker_free_i & MsixWalkerMask) != '0;

  always_comb begin
    asking_flow = '0;
    for (int unsigned s = 0; s < NumLookupSlot; s++) begin
      respond_ready[s] = slot_state_q[s] == SL_ATTACHED
                      && (walker_done_i[slot_walker_q[s]] || walker_retry_q[slot_walker_q[s]]);
      asking[s] = slot_state_q[s] == SL_WAITING && !slot_teardown_q[s];
      prompt[s] = slot_state_q[s] == SL_WAITING
               && (slot_teardown_q[s]
                   || (slot_q[s].client == client_t'(XC_MSIX) && msix_walker_any));
      in_turn[s] = asking[s] && flow_of(slot_q[s].func, slot_q[s].write) == turn_flow_q;
      free_slot[s] = slot_state_q[s] == SL_FREE;
      if (asking[s]) asking_flow[flow_of(slot_q[s].func, slot_q[s].write)] = 1'b1;
    end
  end

  always_comb begin
    respond_slot = '0;
    prompt_slot  = '0;
    prompt_after = '0;
    turn_slot    = '0;
    turn_after   = '0;
    free_index   = '0;
    for (int s = NumLookupSlot - 1; s >= 0; s--) begin
      if (respond_ready[s]) respond_slot = lookup_slot_t'(s);
      if (prompt[s]) prompt_slot = lookup_slot_t'(s);
      if (prompt[s] && lookup_slot_t'(s) >= replay_pointer_q) prompt_after = lookup_slot_t'(s);
      if (in_turn[s]) turn_slot = lookup_slot_t'(s);
      if (in_turn[s] && lookup_slot_t'(s) >= turn_start) turn_after = lookup_slot_t'(s);
      if (free_slot[s] && s != MsixSlot) free_index = lookup_slot_t'(s);
    end
    if ((prompt & ~((slot_mask_t'(1) << replay_pointer_q) - 1'b1)) != '0) begin
      prompt_slot = prompt_after;
    end
    if ((in_turn & ~((slot_mask_t'(1) << turn_start) - 1'b1)) != '0) begin
      turn_slot = turn_after;
    end
    respond_any = respond_ready != '0;
    prompt_any = prompt != '0;
    free_any = (free_slot & ~(slot_mask_t'(1) << MsixSlot)) != '0;
  end

  // Rank every flow by how far its walk tag is ahead of the virtual time. A flow whose tag is
  // behind it counts as level with it and goes before the flows that are level. Ties go round
  // from the flow after the last one charged.
  function automatic rank_t better(rank_t a, rank_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return b.key < a.key ? b : a;
  endfunction

  function automatic rank_t group_best(rank_t [GroupSize-1:0] ranks);
    rank_t [GroupSize-1:0] level;
    level = ranks;
    for (int unsigned span = 1; span < GroupSize; span *= 2) begin
      for (int unsigned i = 0; i + span < GroupSize; i += 2 * span) begin
        level[i] = better(level[i], level[i+span]);
      end
    end
    return level[0];
  endfunction

  always_comb begin
    for (int unsigned f = 0; f < NumFlow; f++) begin
      walk_tag_t gap;
      gap = tag_q[f] - virtual_q;
      behind[f] = gap[WalkTagW-1];
      lead[f] = behind[f] ? '0 : lead_t'(gap);
      turn_rank[f].valid = asking_flow[f];
      turn_rank[f].key = {lead[f], !behind[f], flow_t'(flow_t'(f) - rotate_q)};
      turn_rank[f].flow = flow_t'(f);
      owed_rank[f] = turn_rank[f];
      owed_rank[f].valid = owed_q[f];
    end
  end

  // Compare the group winners pairwise. Every key differs in its rotated flow number, so the
  // order of the compares does not change the winner.
  function automatic rank_t all_best(rank_t [NumGroup-1:0] ranks);
    rank_t [NumGroup-1:0] level;
    level = ranks;
    for (int unsigned span = 1; span < NumGroup; span *= 2) begin
      for (int unsigned i = 0; i + span < NumGroup; i += 2 * span) begin
        level[i] = better(level[i], level[i+span]);
      end
    end
    return level[0].valid ? level[0] : '0;
  endfunction

  // Find the lowest tag in two cycles, first in groups of eight
  assign turn_best = all_best(turn_group_q);
  assign owed_best = all_best(owed_group_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_group_q <= '0;
      owed_group_q <= '0;
      turn_flow_q <= '0;
      turn_valid_q <= 1'b0;
      owed_key_q <= '0;
      place_ok_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NumGroup; g++) begin
        turn_group_q[g] <= group_best(turn_rank[g*GroupSize+:GroupSize]);
        owed_group_q[g] <= group_best(owed_rank[g*GroupSize+:GroupSize]);
      end
      turn_flow_q <= turn_best.flow;
      turn_valid_q <= turn_best.valid;
      owed_key_q <= owed_best.key[KeyW-1:FuncW+1];
      for (int unsigned f = 0; f < NumFlow; f++) begin
        place_ok_q[f] <= {lead[f], !behind[f]} <= owed_key_q;
      end
    end
  end

  // Give a free walker to the waiting flow with the lowest tag. The pick is two cycles old,
  // so no turn is taken for two cycles after a tag moves or a lookup starts to wait, and one
  // turn is in the pipeline at a time, so the walker it saw free is still free at the last
  // stage. While any lookup waits or a turn is in the pipeline, only the turn and MSI-X lookups
  // on their own walker start walks. A turn first looks the page up again, because a walk may
  // have placed its leaf meanwhile, and keeps the turn for a second pass when it must look for
  // the table pointer.
  assign turn_start = turn_slot_q[turn_flow_q] + 1'b1;
  assign turn_pipe = (p1_q.valid && p1_q.turn) || (p2_q.valid && p2_q.turn)
                  || (p3_q.valid && p3_q.turn);
  assign turn_busy = turn_pipe || hold_q;
  assign turn_ready = (in_turn != '0 && turn_valid_q && settle_q == '0 && walker_any && !turn_busy)
                   || (hold_q && !turn_pipe);
  assign shared_ok = p3_q.turn
                  || (asking == '0 && !(p1_q.valid && p1_q.turn) && !(p2_q.valid && p2_q.turn));

  // Pick a client, round robin
  always_comb begin
    client_pick = '0;
    client_any  = 1'b0;
    for (int unsigned i = 0; i < NumXlatClient; i++) begin
      client_t candidate;
      candidate = (int'(client_pointer_q) + i >= NumXlatClient)
                ? client_t'(int'(client_pointer_q) + i - NumXlatClient)
                : client_t'(int'(client_pointer_q) + i);
      if (!client_any && req_valid_i[candidate]) begin
        client_pick = candidate;
        client_any  = 1'b1;
      end
    end
  end

  // Give the picked client a free slot. While flows are owed a slot, a slot goes only to a flow
  // ranked no lower than the best of them, and others' misses are retried. The last slot is kept
  // for MSI-X lookups, which never wait for one.
  assign client_func = req_i[client_pick].func;
  assign client_flow = flow_of(client_func, req_i[client_pick].write);
  assign slot_allowed = owed_q == '0 || place_ok_q[client_flow];

  always_comb begin
    client_slot = free_index;
    client_slot_any = free_any && slot_allowed;
    if (client_pick == client_t'(XC_MSIX)) begin
      client_slot_any = free_any || free_slot[MsixSlot];
      if (!free_any) client_slot = lookup_slot_t'(MsixSlot);
    end
  end

  // Key a probe or a pointer fill by the first page of the 2 MiB region
  assign p1_key = p1_q.pointer ? {p1_q.iova[IovaW-1:PageShift+LevelIndexW], LevelIndexW'(0)}
                               : p1_q.iova[IovaW-1:PageShift];

  // Hold a fill or sweep while another one to its set is in the next two stages, because its
  // RAM read would not see that write. The set of a fill or sweep in the first stage is taken
  // from its own register, because the hash is too slow for the path to the client ready.
  assign p1_hashed = p1_q.pointer ? pointer_set(p1_q.func, p1_q.iova[IovaW-1:PageShift+LevelIndexW])
                                  : leaf_set(p1_q.func, p1_key);
  assign p1_set = p1_q.kind == OP_SWEEP ? p1_q.iova[PageShift+:SetW] : p1_hashed;
  assign p2_set = p2_set_q;
  assign p1_modifies = p1_q.valid && (p1_q.kind == OP_FILL || p1_q.kind == OP_SWEEP);
  assign p2_modifies = p2_q.valid && (p2_q.kind == OP_FILL || p2_q.kind == OP_SWEEP);
  assign sweep_blocked = (p1_modifies && p1_modify_set_q == sweep_set_i)
                      || (p2_modifies && p2_set == sweep_set_i);

  // Compare a fill against its group base, so the picked leaf only meets the last compare
  assign fill_low = set_t'(leaf_fill_i.page[GroupIndexW-1:0]);
  assign fill_blocked = (p1_modifies && (p1_modify_set_q ^ leaf_fill_i.group_set) == fill_low)
                     || (p2_modifies && (p2_set ^ leaf_fill_i.group_set) == fill_low);

  // Choose one operation per cycle
  assign take_respond = respond_any;
  assign take_sweep = !take_respond && sweep_valid_i && !sweep_blocked;
  assign take_fill = !take_respond && !take_sweep && leaf_fill_valid_i && !fill_blocked;
  assign take_replay = !take_respond && !take_sweep && !take_fill && (turn_ready || prompt_any);
  assign take_turn = take_replay && turn_ready;
  assign take_hold = take_turn && hold_q;
  assign replay_slot = take_hold ? hold_slot_q : take_turn ? turn_slot : prompt_slot;
  // Take a request even without a slot for it. Such a lookup is answered if it hits and retried
  // if it misses, so misses that wait for walkers never hold up hits of other functions.
  assign take_client = !take_respond && !take_sweep && !take_fill && !take_replay && enable_i
                    && client_any;

  always_comb begin
    p0_op = '0;
    p0_op.valid = take_respond || take_sweep || take_fill || take_replay || take_client;
    if (take_respond) begin
      p0_op.kind   = OP_RESPOND;
      p0_op.slot   = respond_slot;
      p0_op.walker = slot_walker_q[respond_slot];
    end else if (take_sweep) begin
      p0_op.kind = OP_SWEEP;
      p0_op.iova[PageShift+:SetW] = sweep_set_i;
    end else if (take_fill) begin
      p0_op.kind = OP_FILL;
      p0_op.walker = leaf_fill_i.walker;
      p0_op.last = leaf_fill_i.last;
      p0_op.need = leaf_fill_i.need;
      p0_op.pointer = leaf_fill_i.pointer;
      p0_op.func = leaf_fill_i.func;
      p0_op.iova[IovaW-1:PageShift] = leaf_fill_i.page;
      p0_op.ppn = leaf_fill_i.ppn;
      p0_op.fill_read = leaf_fill_i.read;
      p0_op.fill_write = leaf_fill_i.write;
    end else begin
      p0_op.kind = OP_LOOKUP;
      p0_op.slot = take_replay ? replay_slot : client_slot;
      p0_op.no_slot = take_client && !client_slot_any;
      p0_op.turn = take_turn;
      p0_op.pointer = take_hold || (take_replay && !take_turn && slot_probe_q[replay_slot]);
    end
    if (take_respond || take_replay) begin
      p0_op.client = slot_q[p0_op.slot].client;
      p0_op.id = slot_q[p0_op.slot].id;
      p0_op.func = slot_q[p0_op.slot].func;
      p0_op.qnum = slot_q[p0_op.slot].qnum;
      p0_op.iova = slot_q[p0_op.slot].iova;
      p0_op.write = slot_q[p0_op.slot].write;
    end else if (take_client) begin
      p0_op.client = client_pick;
      p0_op.id = req_i[client_pick].id;
      p0_op.func = req_i[client_pick].func;
      p0_op.qnum = req_i[client_pick].qnum;
      p0_op.iova = req_i[client_pick].iova;
      p0_op.write = req_i[client_pick].write;
    end
  end

  always_comb begin
    req_ready_o = '0;
    if (take_client) req_ready_o[client_pick] = 1'b1;
  end

  assign sweep_ready_o = take_sweep;
  assign leaf_fill_ready_o = take_fill;

  // Look up the caches
  bsp_xlat_leaf u_leaf (
      .clk_i,
      .rst_ni,
      .read_i      (p1_q.valid && p1_q.kind != OP_RESPOND),
      .set_i       (p1_set),
      .func_i      (p1_q.func),
      .pointer_i   (p1_q.pointer),
      .vtag_i      (p1_key[PageW-1:SetW]),
      .hit_o       (leaf_hit),
      .hit_entry_o (leaf_entry),
      .touch_i     (p3_q.valid && p3_q.kind == OP_LOOKUP),
      .fill_i      (p3_q.valid && p3_q.kind == OP_FILL && walker_fill_ok_i[p3_q.walker]),
      .fill_need_i (p3_q.need),
      .fill_ppn_i  (p3_q.ppn),
      .fill_read_i (p3_q.fill_read),
      .fill_write_i(p3_q.fill_write),
      .sweep_i     (p3_q.valid && p3_q.kind == OP_SWEEP),
      .scope_i,
      .cap_i       (cap_leaf_i)
  );

  assign assoc_func_o = p1_q.func;
  assign assoc_tag_o  = p1_q.iova[IovaW-1:PageShift+LevelIndexW];

  // Compare with walkers in flight
  always_comb begin
    for (int unsigned w = 0; w < NumWalker; w++) begin
      merge_match[w] = walker_mergeable_i[w] && walker_func_i[w] == p2_q.func
                    && walker_page_i[w] == p2_q.iova[IovaW-1:PageShift];
    end
  end

  // Advance the pipeline; an invalidation mark makes lookups in flight retry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
      p2_q <= '0;
      p3_q <= '0;
      p1_modify_set_q <= '0;
      p2_set_q <= '0;
      p3_merge_q <= '0;
      p3_root_q <= '0;
      client_pointer_q <= '0;
      replay_pointer_q <= '0;
    end else begin
      if (take_replay && !take_turn) replay_pointer_q <= prompt_slot + 1'b1;
      p1_q <= p0_op;
      p2_q <= p1_q;
      p3_q <= p2_q;
      p1_modify_set_q <= take_sweep ? sweep_set_i : leaf_fill_i.group_set ^ fill_low;
      p2_set_q <= p1_set;
      p2_q.epoch <= epoch_i[p1_q.func];
      p2_q.bypass <= bypass_i[p1_q.func];
      p2_q.teardown <= teardown_i[p1_q.func];
      if (teardown_i[p2_q.func]) p3_q.teardown <= 1'b1;
      if (mark_i && scope_i.mask[p1_q.func]) p2_q.stale <= 1'b1;
      if (mark_i && scope_i.mask[p2_q.func]) p3_q.stale <= 1'b1;
      p3_merge_q <= merge_match;
      p3_root_q  <= root_i[p2_q.func];
      if (take_client) begin
        client_pointer_q <= (int'(client_pick) == NumXlatClient - 1) ? '0 : client_pick + 1'b1;
      end
    end
  end

  // Decide a lookup
  assign stale_now = p3_q.stale || (mark_i && scope_i.mask[p3_q.func]);
  assign teardown_now = p3_q.teardown || teardown_i[p3_q.func];
  assign epoch_ok = p3_q.epoch == epoch_next[p3_q.func];
  assign range_fault = p3_q.iova[HostAddrW-1:IovaW] != '0;
  assign merge_now = p3_merge_q & walker_mergeable_i;
  assign upper_fine = upper_hit_i && !upper_i.coarse;

  // Put a message on its own walker first
  always_comb begin
    walker_usable = shared_ok ? walker_free_i & ~MsixWalkerMask : '0;
    if (p3_q.client == client_t'(XC_MSIX) && msix_walker_any) walker_usable = MsixWalkerMask;
  end

  always_comb begin
    merge_index = '0;
    free_walker = '0;
    for (int w = NumWalker - 1; w >= 0; w--) begin
      if (merge_now[w]) merge_index = walker_t'(w);
      if (walker_usable[w]) free_walker = walker_t'(w);
    end
  end

  assign result = walker_result_i[p3_q.walker];

  always_comb begin
    respond = 1'b0;
    attach = 1'b0;
    wait_walker = 1'b0;
    start = 1'b0;
    probe = 1'b0;
    slot_short = 1'b0;
    attach_walker = '0;
    found = 1'b0;
    found_size = LEAF_4K;
    found_ppn = '0;
    found_read = 1'b0;
    found_write = 1'b0;
    rsp = '0;
    rsp.id = p3_q.id;
    rsp.fault = XF_NONE;
    if (p3_q.valid && p3_q.kind == OP_LOOKUP) begin
      respond = 1'b1;
      // Answer a function in teardown with a retry, which its client discards, so no walk starts
      if (stale_now || !epoch_ok || teardown_now) begin
        rsp.retry = 1'b1;
      end else if (p3_q.bypass) begin
        found = 1'b1;
        found_size = LEAF_BYPASS;
        found_read = 1'b1;
        found_write = 1'b1;
      end else if (range_fault) begin
        rsp.fault = XF_RANGE;
      end else if (leaf_hit && !p3_q.pointer) begin
        found = 1'b1;
        found_ppn = leaf_entry.ppn;
        found_read = leaf_entry.read;
        found_write = leaf_entry.write;
      end else if (large_hit_i) begin
        found = 1'b1;
        found_size = large_i.coarse ? LEAF_1G : LEAF_2M;
        found_ppn = large_i.ppn;
        found_read = large_i.read;
        found_write = large_i.write;
      end else begin
        // Without a cached bottom table, look once more for its pointer in the 4 KiB cache
        respond = 1'b0;
        if (merge_now != '0) begin
          attach = 1'b1;
          attach_walker = merge_index;
        end else if (!p3_q.pointer && !upper_fine) begin
          probe = 1'b1;
        end else if (walker_usable != '0) begin
          attach = 1'b1;
          start = 1'b1;
          attach_walker = free_walker;
        end else begin
          wait_walker = 1'b1;
        end

        // Retry a miss that has no slot, without starting or joining a walk
        if (p3_q.no_slot) begin
          slot_short = 1'b1;
          respond = 1'b1;
          rsp.retry = 1'b1;
          attach = 1'b0;
          start = 1'b0;
          wait_walker = 1'b0;
          probe = 1'b0;
        end
      end
    end else if (p3_q.valid && p3_q.kind == OP_RESPOND) begin
      respond = 1'b1;
      if (walker_retry_i[p3_q.walker] || !epoch_ok) begin
        rsp.retry = 1'b1;
      end else if (result.fault != XF_NONE) begin
        rsp.fault = result.fault;
      end else begin
        found = 1'b1;
        found_size = result.size;
        found_ppn = result.ppn;
        found_read = result.read;
        found_write = result.write;
      end
    end

    // Form the leaf and check the permission the client needs
    rsp.leaf = make_leaf(
      p3_q.func,
      found_size,
      p3_q.iova[HostAddrW-1:PageShift],
      found_ppn,
      found_read,
      found_write,
      p3_q.epoch
    );
    if (found && !(p3_q.write ? found_write : found_read)) rsp.fault = XF_PERMISSION;
  end

  // Start a walker at the deepest cached level
  always_comb begin
    start_o = '0;
    start_o.walker = free_walker;
    start_o.func = p3_q.func;
    start_o.page = p3_q.iova[IovaW-1:PageShift];
    start_o.epoch = p3_q.epoch;
    if (p3_q.pointer && leaf_hit) begin
      start_o.level = LVL_BOTTOM;
      start_o.table_ppn = leaf_entry.ppn;
    end else if (upper_fine) begin
      start_o.level = LVL_BOTTOM;
      start_o.table_ppn = upper_i.ppn;
    end else if (upper_hit_i) begin
      start_o.level = LVL_MIDDLE;
      start_o.table_ppn = upper_i.ppn;
    end else begin
      start_o.level = LVL_TOP;
      start_o.table_ppn = p3_root_q;
    end
  end

  assign start_valid_o = start;

  // Owe slots to flows whose misses found none
  assign grant = take_client && client_slot_any && client_pick != client_t'(XC_MSIX);
  assign owed_retry = slot_short && p3_q.client != client_t'(XC_MSIX);
  assign owed_timeout = owed_wait_q == '1;

  // Forget the debts of the best ranked flows when they leave a free slot unclaimed for long,
  // because a flow whose request was given up never asks again. Flows of functions in teardown
  // are dropped at once.
  always_comb begin
    owed_next = owed_timeout ? owed_q & ~place_ok_q : owed_q;
    if (grant) owed_next[client_flow] = 1'b0;
    if (owed_retry) owed_next[p3_flow] = 1'b1;
    owed_next = owed_next & ~flows_of(teardown_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      owed_wait_q <= '0;
    end else begin
      owed_q <= owed_next;
      if (owed_q == '0 || grant || !free_any || owed_timeout) owed_wait_q <= '0;
      else owed_wait_q <= owed_wait_q + 1'b1;
    end
  end

  // Charge every walk on the shared walkers to its flow, counting a tag behind the virtual time
  // from the virtual time, which then moves to the tag charged. One flow a cycle is checked, and
  // a tag far behind is pulled up to just below the virtual time, so the modular distance
  // between live tags never wraps and the flow still counts as behind.
  assign charge = start && !MsixWalkerMask[free_walker];
  assign p3_flow = flow_of(p3_q.func, p3_q.write);
  assign charge_gap = tag_q[p3_flow] - virtual_q;
  assign charge_tag = charge_gap[WalkTagW-1] ? virtual_q : tag_q[p3_flow];
  assign scrub_gap = tag_q[scrub_q] - virtual_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      virtual_q <= '0;
      rotate_q <= '0;
      scrub_q <= '0;
      p3_step_q <= '0;
      settle_q <= '0;
    end else begin
      p3_step_q <= WalkStep[weight_i[p2_q.func]];
      scrub_q <= scrub_q + 1'b1;
      if (scrub_gap[WalkTagW-1] && scrub_gap != '1) tag_q[scrub_q] <= virtual_q - 1'b1;
      if (charge) begin
        tag_q[p3_flow] <= charge_tag + walk_tag_t'(p3_step_q);
        virtual_q <= charge_tag;
        rotate_q <= p3_flow + 1'b1;
      end
      settle_q <= {settle_q[0], charge || wait_walker || probe};
    end
  end

  // Move the flow's slot pointer past the slot given a turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_slot_q <= '0;
      hold_q <= 1'b0;
      hold_slot_q <= '0;
    end else begin
      if (take_turn && !take_hold) begin
        turn_slot_q[turn_flow_q] <= turn_slot;
      end
      if (take_hold) hold_q <= 1'b0;
      if (p3_q.valid && p3_q.turn && probe) begin
        hold_q <= 1'b1;
        hold_slot_q <= p3_q.slot;
      end
    end
  end

  assign slot_done = respond && !p3_q.no_slot;

  // Track slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= '{default: SL_FREE};
      slot_probe_q <= '0;
      slot_teardown_q <= '0;
      slot_walker_q <= '0;
      slot_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumLookupSlot; s++) begin
        slot_teardown_q[s] <= teardown_i[slot_q[s].func];
      end
      if (take_client && client_slot_any) begin
        slot_state_q[client_slot] <= SL_PIPE;
        slot_q[client_slot] <= '{
            client: client_pick,
            id: req_i[client_pick].id,
            func: req_i[client_pick].func,
            qnum: req_i[client_pick].qnum,
            iova: req_i[client_pick].iova,
            write: req_i[client_pick].write
        };
      end
      if (take_replay) slot_state_q[replay_slot] <= SL_PIPE;
      if (take_respond) slot_state_q[respond_slot] <= SL_RESPONDING;
      if (slot_done) slot_state_q[p3_q.slot] <= SL_FREE;
      if (attach) begin
        slot_state_q[p3_q.slot]  <= SL_ATTACHED;
        slot_walker_q[p3_q.slot] <= attach_walker;
      end
      if (wait_walker || probe) slot_state_q[p3_q.slot] <= SL_WAITING;
      if (p3_q.valid && p3_q.kind == OP_LOOKUP && !p3_q.no_slot) slot_probe_q[p3_q.slot] <= probe;
    end
  end

  always_comb begin
    walker_refs_o = '0;
    for (int unsigned s = 0; s < NumLookupSlot; s++) begin
      if (slot_state_q[s] == SL_ATTACHED || slot_state_q[s] == SL_RESPONDING) begin
        walker_refs_o[slot_walker_q[s]] = 1'b1;
      end
    end
  end

  // Register responses and faults
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q <= '0;
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (respond) begin
        rsp_valid_q[p3_q.client] <= 1'b1;
        rsp_q <= rsp;
      end
      // The scheduler logs its own faults with the queue, and MSI-X logs FK_MSIX_XLAT
      fault_valid_q <= respond && rsp.fault != XF_NONE && p3_q.client == client_t'(XC_QUEUE);
      fault_q.func  <= p3_q.func;
      fault_q.qnum  <= p3_q.qnum;
      fault_q.kind  <= FK_XLAT;
      fault_q.addr  <= p3_q.iova;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = {NumXlatClient{rsp_q}};
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;

  assign leaf_fill_done_o = p3_q.valid && p3_q.kind == OP_FILL && p3_q.last;
  assign leaf_fill_done_walker_o = p3_q.walker;
  assign sweep_busy_o = (p1_q.valid && p1_q.kind == OP_SWEEP)
                     || (p2_q.valid && p2_q.kind == OP_SWEEP)
                     || (p3_q.valid && p3_q.kind == OP_SWEEP);

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumXlatClient; c++) begin : g_client
    `BSP_ASSERT_STABLE(LookupReqStable, req_valid_i[c], req_ready_o[c], req_i[c])
  end
  `BSP_ASSERT(LookupOneResponse, $countones(rsp_valid_q) <= 1)

  // Every accepted request holds one slot until its one response
  int unsigned accepted_total, answered_total, slots_busy;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_total <= 0;
      answered_total <= 0;
    end else begin
      accepted_total <= accepted_total + int'(take_client && client_slot_any);
      answered_total <= answered_total + int'(slot_done);
    end
  end
  always_comb begin
    slots_busy = 0;
    for (int unsigned s = 0; s < NumLookupSlot; s++) slots_busy += int'(slot_state_q[s] != SL_FREE);
  end
  `BSP_ASSERT(LookupSlotsMatchRequests, slots_busy == accepted_total - answered_total)
  `BSP_ASSERT(LookupSlotFree,
              take_client && client_slot_any |-> slot_state_q[client_slot] == SL_FREE)
  `BSP_ASSERT(LookupSlotInPipe,
              p3_q.valid && p3_q.kind == OP_LOOKUP && !p3_q.no_slot
              |-> slot_state_q[p3_q.slot] == SL_PIPE)
  `BSP_ASSERT(LookupNoSlotNoPark, p3_q.valid && p3_q.no_slot |-> !(attach || wait_walker || probe))
  `BSP_ASSERT(LookupNoSlotNoStart, p3_q.valid && p3_q.no_slot |-> !start)
  `BSP_ASSERT(LookupMsixSlotKept,
              take_client && client_slot_any && client_pick != client_t'(XC_MSIX)
              |-> client_slot != lookup_slot_t'(MsixSlot))
  `BSP_ASSERT(LookupPlaceOrder, grant && owed_q != '0 |-> place_ok_q[client_flow])
  `BSP_ASSERT(LookupSlotResponding,
              p3_q.valid && p3_q.kind == OP_RESPOND |-> slot_state_q[p3_q.slot] == SL_RESPONDING)
  `BSP_ASSERT(LookupRespondDone,
              p3_q.valid && p3_q.kind == OP_RESPOND
              |-> walker_done_i[p3_q.walker] || walker_retry_i[p3_q.walker])
  `BSP_ASSERT(LookupAttachLive, attach |-> walker_mergeable_i[attach_walker] || start)
  `BSP_ASSERT(LookupHitOwnFunc,
              p3_q.valid && p3_q.kind == OP_LOOKUP && leaf_hit |-> leaf_entry.func == p3_q.func)
  `BSP_ASSERT(LookupLargeOwnFunc,
              p3_q.valid && p3_q.kind == OP_LOOKUP && large_hit_i |-> large_i.func == p3_q.func)
  `BSP_ASSERT(LookupStaleNoStart, start |-> !stale_now && epoch_ok)
  `BSP_ASSERT(LookupTeardownNoStart, start |-> !teardown_i[p3_q.func])
  `BSP_ASSERT(LookupMsixWalkerKept,
              start && p3_q.client != client_t'(XC_MSIX) |-> !MsixWalkerMask[free_walker])
  `BSP_ASSERT(LookupRspEpoch, respond && !rsp.retry |-> rsp.leaf.epoch == epoch_next[p3_q.func])

  // A turn finds the walker it was given, and every other start waits while a lookup waits
  `BSP_ASSERT(LookupTurnWalker, p3_q.valid && p3_q.turn |-> !wait_walker)
  `BSP_ASSERT(LookupTurnOnly, charge && asking != '0 |-> p3_q.turn)
  `BSP_ASSERT(LookupTurnAlone, take_turn |-> !turn_pipe)
  `BSP_ASSERT(LookupHoldWaits, hold_q |-> slot_state_q[hold_slot_q] == SL_WAITING)
  `BSP_ASSERT(LookupHoldPointer, p3_q.valid && p3_q.turn && p3_q.pointer |-> !probe)

  // Every tag stays within one step above the virtual time, and far from wrapping below it
  for (genvar f = 0; f < NumFlow; f++) begin : g_tag
    walk_tag_t gap;
    assign gap = tag_q[f] - virtual_q;
    `BSP_ASSERT(LookupTagNear, gap[WalkTagW-1] ? gap[WalkTagW-2] : gap <= walk_tag_t'(WalkUnit))
  end

  // A turn's walk starts at the lowest tag of every flow that waited when it was picked, which
  // is every flow waiting for the last five cycles
  logic [2:0] asking_age_q[NumFlow];
  logic turn_out_of_order;
  always_comb begin
    turn_out_of_order = 1'b0;
    for (int unsigned f = 0; f < NumFlow; f++) begin
      if (charge && p3_q.turn && !p3_q.pointer && asking_flow[f] && asking_age_q[f] >= 3'd5
          && p3_flow != flow_t'(f) && turn_rank[f].key < turn_rank[p3_flow].key) begin
        turn_out_of_order = 1'b1;
      end
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < NumFlow; f++) asking_age_q[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFlow; f++) begin
        if (!asking_flow[f]) asking_age_q[f] <= '0;
        else if (asking_age_q[f] != '1) asking_age_q[f] <= asking_age_q[f] + 1'b1;
      end
    end
  end
  `BSP_ASSERT(LookupTurnOrder, !turn_out_of_order)

  // Fills name the set of their leaf through the group base
  set_t fill_set;
  assign fill_set = leaf_fill_i.pointer
                  ? pointer_set(leaf_fill_i.func, leaf_fill_i.page[PageW-1:LevelIndexW])
                  : leaf_set(leaf_fill_i.func, leaf_fill_i.page);
  `BSP_ASSERT(LookupModifySet, p1_modifies |-> p1_modify_set_q == p1_set)
  `BSP_ASSERT(LookupFillSet, leaf_fill_valid_i |-> (leaf_fill_i.group_set ^ fill_low) == fill_set)
`endif

endmodule
