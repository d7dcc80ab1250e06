// Completion intake

`include "bsp_assert.svh"

module bsp_cpl_rx
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       init_done_i,
    input func_mask_t func_teardown_i,

    // Completions in
    input  logic   rc_valid_i,
    output logic   rc_ready_o,
    input  logic   rc_sop_i,
    input  logic   rc_eop_i,
    input  hdr_t   rc_hdr_i,
    input  func_t  rc_func_i,
    input  lanes_t rc_dw_en_i,
    input  data_t  rc_data_i,

    // Tag table
    output tag_t       tag_read_o,
    input  tag_state_t tag_state_i,
    output logic       tag_write_o,
    output tag_t       tag_write_tag_o,
    output tag_flags_t tag_flags_o,
    output tag_count_t tag_count_o,
    output logic       tag_done_o,
    output tag_t       tag_done_tag_o,
    output logic       fetch_free_o,

    // Line buffer
    output logic                    line_req_o,
    output logic                    line_reuse_o,
    output tag_t                    line_tag_o,
    output logic   [LineIndexW-1:0] line_index_o,
    output lanes_t                  line_dw_en_o,
    output data_t                   line_data_o,
    input  logic                    line_grant_i,

    // Ready queue and request ends
    output logic         ready_push_o,
    output ready_entry_t ready_entry_o,
    output logic         end_valid_o,
    output req_end_t     end_o,

    // Sweep
    output logic         [NumHazard-1:0] hazard_valid_o,
    output tag_t         [NumHazard-1:0] hazard_tag_o,
    output logic                         event_busy_o,
    input  logic                         sweep_valid_i,
    input  sweep_event_t                 sweep_i,

    // Deliveries
    output logic       walk_cpl_valid_o,
    output walk_cpl_t  walk_cpl_o,
    output logic       fetch_cpl_valid_o,
    output fetch_cpl_t fetch_cpl_o,
    output logic       fault_valid_o,
    output fault_t     fault_o,

    // Queue and status of a failed data read
    output logic    fail_valid_o,
    output qid_t    fail_queue_o,
    output status_e fail_status_o
);

  // Header fields decoded ahead of the check
  typedef struct packed {
    logic tag_ok;
    logic fmt_ok;
    logic success;
    logic unsupported;
    logic status_ok;
    logic poison;
    logic [6:0] lower_addr;
    logic [12:0] byte_count;
    logic final_tlp;
    logic [PosW-1:0] bytes;
    logic [LineCntW-1:0] tlp_lines;
  } hdr_info_t;

  // Checked beat
  typedef struct packed {
    tag_t tag;
    tag_class_e tclass;
    logic store;
    logic reuse;
    logic [LineIndexW-1:0] index;
    logic eop;
    logic finish;
    end_kind_e kind;
    logic [FetchIdW-1:0] fetch_id;
    func_t func;
    logic epoch;
    logic [LineCntW-1:0] nlines;
    logic fault_valid;
    fault_t fault;
    lanes_t dw_en;
    data_t data;
  } beat_t;

  // Decision for the rest of the TLP
  typedef struct packed {
    tag_t tag;
    tag_class_e tclass;
    logic store;
    logic [LineCntW-1:0] index;
    logic finish;
    end_kind_e kind;
    logic [FetchIdW-1:0] fetch_id;
    func_t func;
    logic epoch;
    logic [LineCntW-1:0] nlines;
  } context_t;

  logic stall, advance;

  logic s0_valid_q, s0_sop_q, s0_eop_q;
  hdr_t   s0_hdr_q;
  func_t  s0_func_q;
  lanes_t s0_dw_en_q;
  data_t  s0_data_q;
  tag_t   s0_tag_q;
  logic   open_valid_q;
  tag_t   open_tag_q;
  tag_t   rc_tag;
  cpl_hdr_t rc_hdr, s0_hdr;
  logic unused_header;

  hdr_info_t s0_info;
  tag_state_t s0_state;

  logic s1_valid_q, s1_sop_q, s1_eop_q;
  func_t s1_func_q;
  lanes_t s1_dw_en_q;
  data_t s1_data_q;
  tag_t s1_tag_q;
  tag_state_t s1_state_q;
  hdr_info_t s1_info_q;
  context_t ctx_q, ctx_d;

  logic known, func_ok, la_ok, bc_ok, accept;
  logic teardown, fail_new, drop_new, store, finish;
  end_kind_e kind;
  logic s1_write;
  tag_flags_t flags_new;
  tag_count_t count_new;
  logic [LineCntW-1:0] first_index;
  logic reuse;
  fault_kind_e fault_kind;
  logic fault_raise;
  beat_t s1_beat;

  logic s2_valid_q;
  beat_t s2_q;
  logic s2_fire, s2_done;
  logic walk_deliver, fetch_deliver;

  walker_t s2_walker;
  data_t   walk_buf_q  [NumWalker];
  data_t   walk_merged;

  logic walk_cpl_valid_q, fetch_cpl_valid_q, fault_valid_q;
  walk_cpl_t walk_cpl_q;
  fetch_cpl_t fetch_cpl_q;
  fault_t fault_q;

  logic fail_tlp, fail_timeout, fail_valid_q;
  qid_t fail_queue_q;
  status_e fail_status_q;

  // Hold the intake while a data beat waits for a line
  assign stall = s2_valid_q && s2_q.store && (s2_q.tclass == TC_DATA) && !line_grant_i;
  assign advance = !stall;
  assign rc_ready_o = init_done_i && advance;

  // Take the beat
  assign rc_hdr = cpl_hdr_t'(rc_hdr_i);
  assign unused_header = ^{rc_hdr.unused, rc_hdr.requester, rc_hdr.rsvd, rc_hdr.lower_addr,
                           rc_hdr.completer, rc_hdr.status, rc_hdr.bcm, rc_hdr.byte_count,
                           rc_hdr.dw0, s0_hdr.unused, s0_hdr.requester, s0_hdr.rsvd,
                           s0_hdr.completer, s0_hdr.bcm, sweep_i.nlines};
  assign rc_tag = rc_sop_i ? TagW'(rc_hdr.tag) : open_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q   <= 1'b0;
      open_valid_q <= 1'b0;
      open_tag_q   <= '0;
    end else if (advance) begin
      s0_valid_q <= rc_valid_i && rc_ready_o;
      if (rc_valid_i && rc_ready_o) begin
        open_valid_q <= !rc_eop_i;
        open_tag_q   <= rc_tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && rc_valid_i && rc_ready_o) begin
      s0_sop_q   <= rc_sop_i;
      s0_eop_q   <= rc_eop_i;
      s0_hdr_q   <= rc_hdr_i;
      s0_func_q  <= rc_func_i;
      s0_dw_en_q <= rc_dw_en_i;
      s0_data_q  <= rc_data_i;
      s0_tag_q   <= rc_tag;
    end
  end

  // Decode the header
  assign s0_hdr = cpl_hdr_t'(s0_hdr_q);

  always_comb begin
    logic [10:0] length_dw;
    logic [12:0] avail;
    logic [13:0] span;
    length_dw = (s0_hdr.dw0.length == '0) ? 11'd1024 : {1'b0, s0_hdr.dw0.length};
    avail = {length_dw, 2'b00} - 13'(s0_hdr.lower_addr[1:0]);
    s0_info.tag_ok = ({8'b0, s0_hdr.tag} < 16'(NumTag));
    s0_info.success = (s0_hdr.status == CPL_SC);
    s0_info.unsupported = (s0_hdr.status == CPL_UR) || (s0_hdr.status == CPL_CRS);
    s0_info.status_ok = s0_info.success || s0_info.unsupported || (s0_hdr.status == CPL_CA);
    s0_info.fmt_ok = (s0_hdr.dw0.kind == TypeCpl)
                     && (!s0_info.success || s0_hdr.dw0.fmt == FmtData3);
    s0_info.poison = s0_hdr.dw0.ep;
    s0_info.lower_addr = s0_hdr.lower_addr;
    s0_info.byte_count = (s0_hdr.byte_count == '0) ? 13'd4096 : {1'b0, s0_hdr.byte_count};
    s0_info.final_tlp = (s0_info.byte_count <= avail);
    s0_info.bytes = s0_info.final_tlp ? PosW'(s0_info.byte_count) : PosW'(avail);
    span = 14'(s0_hdr.lower_addr[5:0]) + 14'(s0_info.bytes) + 14'd63;
    s0_info.tlp_lines = LineCntW'(span >> 6);
  end

  // Read the tag entry
  assign tag_read_o = s0_tag_q;

  always_comb begin
    s0_state = tag_state_i;
    if (s1_write && (s1_tag_q == s0_tag_q)) begin
      s0_state.flags = flags_new;
      s0_state.count = count_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else if (advance) s1_valid_q <= s0_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (advance && s0_valid_q) begin
      s1_sop_q   <= s0_sop_q;
      s1_eop_q   <= s0_eop_q;
      s1_func_q  <= s0_func_q;
      s1_dw_en_q <= s0_dw_en_q;
      s1_data_q  <= s0_data_q;
      s1_tag_q   <= s0_tag_q;
      s1_state_q <= s0_state;
      s1_info_q  <= s0_info;
    end
  end

  // Check the header against the request
  always_comb begin
    logic [6:0] la_expected;
    la_expected = {s1_state_q.fixed.lo6 ^ s1_state_q.count.pos[6], s1_state_q.count.pos[5:0]};
    known = s1_info_q.tag_ok && s1_state_q.flags.busy && s1_state_q.flags.pending;
    func_ok = (s1_func_q == s1_state_q.fixed.func);
    la_ok = (s1_info_q.lower_addr == la_expected);
    bc_ok = (s1_info_q.byte_count == 13'(s1_state_q.count.remaining));
    if (s1_info_q.success) begin
      accept = known && func_ok && s1_info_q.fmt_ok && la_ok && bc_ok;
    end else begin
      accept = known && func_ok && s1_info_q.fmt_ok && s1_info_q.status_ok;
    end

    teardown = func_teardown_i[s1_state_q.fixed.func] && (s1_state_q.fixed.tclass == TC_DATA);
    fail_new = s1_state_q.flags.fail || (s1_info_q.success && s1_info_q.poison);
    drop_new = s1_state_q.flags.drop || teardown;
    store = accept && s1_info_q.success && !fail_new && !drop_new;
    finish = accept && (!s1_info_q.success || s1_info_q.final_tlp);

    if (!s1_info_q.success) kind = s1_info_q.unsupported ? END_UR : END_CA;
    else if (fail_new) kind = END_POISON;
    else if (drop_new) kind = END_DROP;
    else kind = END_OK;

    first_index = LineCntW'(s1_state_q.count.pos[PosW-1:6]);

    // A TLP that starts inside the last line written fills the rest of that line
    reuse = (s1_state_q.count.nlines != '0) && (first_index != s1_state_q.count.nlines);

    flags_new = s1_state_q.flags;
    flags_new.fail = fail_new;
    flags_new.drop = drop_new;
    flags_new.pending = !finish;
    flags_new.ready = finish && (s1_state_q.fixed.tclass == TC_DATA);
    count_new = s1_state_q.count;
    if (s1_info_q.success) begin
      count_new.pos = s1_state_q.count.pos + s1_info_q.bytes;
      count_new.remaining = s1_state_q.count.remaining - s1_info_q.bytes;
    end
    if (store && s1_state_q.fixed.tclass == TC_DATA) begin
      count_new.nlines = first_index + s1_info_q.tlp_lines;
    end

    fault_raise = 1'b1;
    if (!accept) fault_kind = FK_CPL_UNEXPECTED;
    else if (!s1_info_q.success) fault_kind = s1_info_q.unsupported ? FK_CPL_UR : FK_CPL_CA;
    else begin
      fault_kind  = FK_CPL_POISON;
      fault_raise = s1_info_q.poison;
    end
  end

  assign s1_write = advance && s1_valid_q && s1_sop_q && accept;
  assign tag_write_o = s1_write;
  assign tag_write_tag_o = s1_tag_q;
  assign tag_flags_o = flags_new;
  assign tag_count_o = count_new;

  // Apply the decision to each beat
  always_comb begin
    ctx_d = ctx_q;
    if (s1_sop_q) begin
      ctx_d = '{
          tag: s1_tag_q,
          tclass: s1_state_q.fixed.tclass,
          store: store,
          index: first_index,
          finish: finish,
          kind: kind,
          fetch_id: s1_state_q.fixed.fetch_id,
          func: s1_state_q.fixed.func,
          epoch: s1_state_q.fixed.epoch,
          nlines: count_new.nlines
      };
    end

    s1_beat = '{
        tag: ctx_d.tag,
        tclass: ctx_d.tclass,
        store: ctx_d.store,
        reuse: s1_sop_q && reuse,
        index: LineIndexW'(ctx_d.index),
        eop: s1_eop_q,
        finish: ctx_d.finish,
        kind: ctx_d.kind,
        fetch_id: ctx_d.fetch_id,
        func: ctx_d.func,
        epoch: ctx_d.epoch,
        nlines: ctx_d.nlines,
        fault_valid: s1_sop_q && fault_raise,
        fault: '{
            func: accept ? s1_state_q.fixed.func : s1_func_q,
            qnum: accept ? s1_state_q.fixed.qnum : '0,
            kind: fault_kind,
            addr: 64'(s1_tag_q)
        },
        dw_en: s1_dw_en_q,
        data: s1_data_q
    };
    ctx_d.index = ctx_d.index + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      if (s1_valid_q) ctx_q <= ctx_d;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) s2_q <= s1_beat;
  end

  // Store, deliver and finish
  assign s2_fire = s2_valid_q && advance;
  assign s2_done = s2_fire && s2_q.eop && s2_q.finish;

  assign line_req_o = s2_valid_q && s2_q.store && (s2_q.tclass == TC_DATA);
  assign line_reuse_o = s2_q.reuse;
  assign line_tag_o = s2_q.tag;
  assign line_index_o = s2_q.index;
  assign line_dw_en_o = s2_q.dw_en;
  assign line_data_o = s2_q.data;

  assign ready_push_o = s2_done && (s2_q.tclass == TC_DATA);
  assign ready_entry_o = '{
          tag: s2_q.tag,
          func: s2_q.func,
          kind: s2_q.kind,
          nlines: s2_q.nlines
      };
  assign tag_done_o = s2_done && (s2_q.tclass != TC_DATA);
  assign tag_done_tag_o = s2_q.tag;
  assign fetch_free_o = s2_done && (s2_q.tclass == TC_FETCH);
  assign end_valid_o = s2_done;
  assign end_o = '{tclass: s2_q.tclass, func: s2_q.func, epoch: s2_q.epoch};

  assign walk_deliver = s2_done && (s2_q.tclass == TC_WALK);
  assign fetch_deliver = s2_fire && (s2_q.tclass == TC_FETCH)
                         && (s2_q.store || (s2_q.eop && s2_q.finish));

  // Hold off the sweep while this stage owns an output
  assign event_busy_o = s2_valid_q && (s2_q.fault_valid || (s2_q.tclass != TC_DATA)
                                       || (s2_q.eop && s2_q.finish));

  // Report the tags of TLPs already inside the intake, which a sweep update would miss
  assign hazard_valid_o = {open_valid_q, s0_valid_q, s1_valid_q, s2_valid_q};
  assign hazard_tag_o = {open_tag_q, s0_tag_q, s1_tag_q, s2_q.tag};

  // Assemble walk data
  assign s2_walker = WalkerW'(s2_q.tag);

  always_comb begin
    walk_merged = walk_buf_q[s2_walker];
    for (int lane = 0; lane < NumLane; lane++) begin
      if (s2_q.dw_en[lane]) walk_merged[32*lane+:32] = s2_q.data[32*lane+:32];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_fire && s2_q.store && s2_q.tclass == TC_WALK) walk_buf_q[s2_walker] <= walk_merged;
  end

  // Register deliveries and faults
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_cpl_valid_q <= 1'b0;
      fetch_cpl_valid_q <= 1'b0;
      fault_valid_q <= 1'b0;
    end else begin
      // Report a walk timeout only when its quarantine ends, because the walker reuses the tag.
      walk_cpl_valid_q <= walk_deliver
                          || (sweep_valid_i && sweep_i.release_tag
                              && sweep_i.fixed.tclass == TC_WALK);
      fetch_cpl_valid_q <= fetch_deliver
                           || (sweep_valid_i && sweep_i.timeout
                               && sweep_i.fixed.tclass == TC_FETCH);
      fault_valid_q <= (s2_fire && s2_q.fault_valid) || (sweep_valid_i && sweep_i.timeout);
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_deliver) begin
      walk_cpl_q <= '{walker: s2_walker, err: (s2_q.kind != END_OK), data: walk_merged};
    end else if (sweep_valid_i) begin
      walk_cpl_q <= '{walker: WalkerW'(sweep_i.tag), err: 1'b1, data: '0};
    end

    if (fetch_deliver) begin
      fetch_cpl_q <= '{
          fetch_id: s2_q.fetch_id,
          last: s2_q.eop && s2_q.finish,
          err: s2_q.kind != END_OK,
          status: end_status(s2_q.kind),
          offset: {s2_q.index, 6'b0},
          dw_en: s2_q.store ? s2_q.dw_en : '0,
          data: s2_q.data
      };
    end else if (sweep_valid_i) begin
      fetch_cpl_q <= '{
          fetch_id: sweep_i.fixed.fetch_id,
          last: 1'b1,
          err: 1'b1,
          status: ST_TIMEOUT,
          offset: '0,
          dw_en: '0,
          data: '0
      };
    end

    if (s2_fire && s2_q.fault_valid) begin
      fault_q <= s2_q.fault;
    end else if (sweep_valid_i) begin
      fault_q <= '{
          func: sweep_i.fixed.func,
          qnum: sweep_i.fixed.qnum,
          kind: FK_CPL_TIMEOUT,
          addr: 64'(sweep_i.tag)
      };
    end
  end

  assign walk_cpl_valid_o = walk_cpl_valid_q;
  assign walk_cpl_o = walk_cpl_q;
  assign fetch_cpl_valid_o = fetch_cpl_valid_q;
  assign fetch_cpl_o = fetch_cpl_q;
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;

  // Name the queue and status of each failing TLP or timeout of a data read
  // The read's done waits until the drain has returned its tag, and the freed tag can already
  // carry the next read of the queue, so the scheduler stops the queue on this notice instead.
  // A failing beat stores nothing, so it never stalls and the notice needs no advance.
  assign fail_tlp = s2_valid_q && s2_q.fault_valid && (s2_q.tclass == TC_DATA)
                    && (s2_q.fault.kind != FK_CPL_UNEXPECTED);
  assign fail_timeout = sweep_valid_i && sweep_i.timeout && (sweep_i.fixed.tclass == TC_DATA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fail_valid_q <= 1'b0;
    else fail_valid_q <= fail_tlp || fail_timeout;
  end

  always_ff @(posedge clk_i) begin
    if (fail_tlp) begin
      fail_queue_q  <= qid(s2_q.fault.func, s2_q.fault.qnum);
      fail_status_q <= end_status(s2_q.kind);
    end else if (fail_timeout) begin
      fail_queue_q  <= qid(sweep_i.fixed.func, sweep_i.fixed.qnum);
      fail_status_q <= ST_TIMEOUT;
    end
  end

  assign fail_valid_o  = fail_valid_q;
  assign fail_queue_o  = fail_queue_q;
  assign fail_status_o = fail_status_q;

`ifndef SYNTHESIS
  `BSP_ASSERT_STABLE(RcStable, rc_valid_i, rc_ready_o, {rc_sop_i, rc_eop_i, rc_hdr_i, rc_func_i,
                                                        rc_dw_en_i, rc_data_i})
  `BSP_ASSERT_KNOWN(RcValidKnown, rc_valid_i)
  `BSP_ASSERT(RcSopWhenClosed, rc_valid_i |-> (rc_sop_i == !open_valid_q))
  `BSP_ASSERT(RxStoreHasLanes, s2_valid_q && s2_q.store |-> s2_q.dw_en != '0)
  `BSP_ASSERT(
      RxLinesPerTag,
      s2_valid_q && s2_q.store && s2_q.tclass == TC_DATA |-> s2_q.nlines <= LineCntW'(LinesPerTag))
  `BSP_ASSERT(RxSweepNoClash, sweep_valid_i |-> !event_busy_o)
  `BSP_ASSERT(RxFailNotHeld, fail_tlp |-> advance && !s2_q.store)
  `BSP_ASSERT(RxReservedUnexpected,
              s1_valid_q && s1_sop_q && !s1_info_q.status_ok |-> !accept
              && fault_kind == FK_CPL_UNEXPECTED)
  `BSP_ASSERT_KNOWN(RxWalkValidKnown, walk_cpl_valid_o)
  `BSP_ASSERT_KNOWN(RxFetchValidKnown, fetch_cpl_valid_o)
  `BSP_ASSERT_KNOWN(RxFaultValidKnown, fault_valid_o)
  `BSP_ASSERT_KNOWN(RxReadyPushKnown, ready_push_o)
`endif

endmodule
