// RQ header and data multiplexer

`include "bsp_assert.svh"

module bsp_sched_rq
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
#(
    parameter int unsigned PayDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input func_mask_t func_bme_i,
    input func_mask_t func_teardown_i,
    input func_mask_t func_scrub_i,
    input logic       pf_epoch_i,

    // Walk reads
    input  logic      walk_valid_i,
    output logic      walk_ready_o,
    input  walk_req_t walk_i,

    // Descriptor fetches
    input  logic       fetch_valid_i,
    output logic       fetch_ready_o,
    input  fetch_req_t fetch_i,
    input  logic       fetch_tag_valid_i,
    input  tag_t       fetch_tag_i,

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

    // Data reads from the contexts
    input  logic       read_valid_i,
    output logic       read_ready_o,
    input  sched_req_t read_i,
    input  logic       data_tag_valid_i,
    input  tag_t       data_tag_i,

    // D2H writes from the staging unit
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

    output logic      rd_issue_valid_o,
    output rd_issue_t rd_issue_o,

    // Write deficit charge for records and MSI-X
    output logic                charge_valid_o,
    input  logic                charge_ready_i,
    output func_t               charge_func_o,
    output logic  [ChargeW-1:0] charge_bytes_o,

    // End of read descriptors
    output logic    issued_valid_o,
    input  logic    issued_ready_i,
    output issued_t issued_o,

    // Gate drops
    output logic   fault_valid_o,
    input  logic   fault_ready_i,
    output fault_t fault_o,

    // Quota of reads that never left
    output logic           release_valid_o,
    output quota_release_t release_o,

    output func_mask_t busy_o
);

  localparam int unsigned NumSrc = 6;
  localparam int unsigned PayCountW = $clog2(PayDepth + 1);

  typedef struct packed {
    func_t func;
    logic  translated;
    func_t xfunc;
    logic  perm_ok;
  } gate_t;

  // Per-function discard of a read descriptor after a drop
  func_mask_t drop_valid_q;
  slot_t [NumFunc-1:0] drop_slot_q;
  logic prefer_write_q;
  logic lock_q;
  logic [NumSrc-1:0] lock_sel_q;

  // Payload queue
  logic pay_push, pay_in_ready, pay_valid, pay_pop;
  pay_entry_t pay_in, pay_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the ready output covers it
  logic [PayCountW-1:0] pay_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BeatCountW-1:0] beat_q;
  logic pay_room;

  // Header choice
  logic [NumSrc-1:0] cand;
  gate_t [NumSrc-1:0] gate_info;
  hdr_t [NumSrc-1:0] hdr;
  logic [NumSrc-1:0] gate_ok;
  logic [NumSrc-1:0] sel;
  rq_src_e sel_src;
  logic sel_any, sel_ok, accept, drop;

  // Read head
  logic read_tracked, read_side, side_pop;
  hdr_t read_hdr;
  mem_hdr_t read_mem_hdr;
  hdr_t fetch_hdr;
  mem_hdr_t fetch_mem_hdr;

  function automatic logic gate(gate_t info, func_mask_t bme, func_mask_t teardown);
    return bme[info.func] && !teardown[info.func]
           && (!info.translated || (info.xfunc == info.func && info.perm_ok));
  endfunction

  // Insert the tag into the headers built upstream
  always_comb begin
    read_mem_hdr = mem_hdr_t'(read_i.hdr);
    read_mem_hdr.tag = 8'(data_tag_i);
    read_hdr = hdr_t'(read_mem_hdr);
    fetch_mem_hdr = mem_hdr_t'(mem_hdr(fetch_i.addr, 13'({fetch_i.count, 5'b0}), 1'b0, 8'h00));
    fetch_mem_hdr.tag = 8'(fetch_tag_i);
    fetch_hdr = hdr_t'(fetch_mem_hdr);
  end

  // Sort the read head
  assign read_tracked = drop_valid_q[read_i.func] && (drop_slot_q[read_i.func] == read_i.slot);
  assign read_side = read_i.void_req || read_i.marker || read_tracked;
  assign side_pop = read_valid_i && read_side && issued_ready_i;

  always_comb begin
    gate_info[RQ_WALK] = '{func: '0, translated: 1'b0, xfunc: '0, perm_ok: 1'b1};
    gate_info[RQ_FETCH] = '{
        func: fetch_i.func,
        translated: 1'b1,
        xfunc: fetch_i.xfunc,
        perm_ok: fetch_i.read_ok
    };
    gate_info[RQ_RECORD] = '{
        func: rec_hdr_i.func,
        translated: rec_hdr_i.translated,
        xfunc: rec_hdr_i.xfunc,
        perm_ok: rec_hdr_i.perm_ok
    };
    gate_info[RQ_MSIX] = '{
        func: msi_hdr_i.func,
        translated: msi_hdr_i.translated,
        xfunc: msi_hdr_i.xfunc,
        perm_ok: msi_hdr_i.perm_ok
    };
    gate_info[RQ_READ] = '{
        func: read_i.func,
        translated: 1'b1,
        xfunc: read_i.xfunc,
        perm_ok: read_i.perm_ok
    };
    gate_info[RQ_WRITE] = '{
        func: wr_hdr_i.func,
        translated: wr_hdr_i.translated,
        xfunc: wr_hdr_i.xfunc,
        perm_ok: wr_hdr_i.perm_ok
    };
    for (int unsigned s = 0; s < NumSrc; s++) begin
      gate_ok[s] = gate(gate_info[s], func_bme_i, func_teardown_i);
    end
    hdr[RQ_WALK]   = mem_hdr({12'b0, walk_i.addr, 6'b0}, 13'd64, 1'b0, 8'(walk_i.walker));
    hdr[RQ_FETCH]  = fetch_hdr;
    hdr[RQ_RECORD] = rec_hdr_i.hdr;
    hdr[RQ_MSIX]   = msi_hdr_i.hdr;
    hdr[RQ_READ]   = read_hdr;
    hdr[RQ_WRITE]  = wr_hdr_i.hdr;
  end

  assign pay_room = pay_in_ready;

  // Find sources that can move. One that will fail the gate also needs room to log its fault.
  always_comb begin
    // A walk is the PF's own read: it waits for the PF's bus mastering rather than being dropped
    cand[RQ_WALK] = walk_valid_i && gate_ok[RQ_WALK];
    cand[RQ_FETCH] = fetch_valid_i && (fetch_tag_valid_i || !gate_ok[RQ_FETCH]);
    cand[RQ_RECORD] = rec_hdr_valid_i && pay_room && charge_ready_i;
    cand[RQ_MSIX] = msi_hdr_valid_i && pay_room && charge_ready_i;
    cand[RQ_READ] = read_valid_i && !read_side && issued_ready_i
                    && (data_tag_valid_i || !gate_ok[RQ_READ]);
    cand[RQ_WRITE] = wr_hdr_valid_i && (pay_room || wr_hdr_i.beats == '0);
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (!gate_ok[s] && !fault_ready_i) cand[s] = 1'b0;
    end
  end

  // Pick by fixed priority, then reads and writes in turn. A header waiting on RQ keeps its place.
  always_comb begin
    sel = '0;
    if (lock_q) sel = lock_sel_q;
    else if (cand[RQ_WALK]) sel[RQ_WALK] = 1'b1;
    else if (cand[RQ_FETCH]) sel[RQ_FETCH] = 1'b1;
    else if (cand[RQ_RECORD]) sel[RQ_RECORD] = 1'b1;
    else if (cand[RQ_MSIX]) sel[RQ_MSIX] = 1'b1;
    else if (cand[RQ_READ] && (!cand[RQ_WRITE] || !prefer_write_q)) sel[RQ_READ] = 1'b1;
    else if (cand[RQ_WRITE]) sel[RQ_WRITE] = 1'b1;
  end

  always_comb begin
    sel_src = RQ_WALK;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (sel[s]) sel_src = rq_src_e'(s);
    end
  end

  // A header already waiting on RQ is never withdrawn, even when its function's teardown
  // starts meanwhile, because a stream beat must stay until it is taken
  assign sel_any = (sel != '0);
  assign sel_ok = gate_ok[sel_src] || lock_q;
  assign rq_hdr_valid_o = sel_any && sel_ok;
  assign rq_hdr_o = hdr[sel_src];
  assign rq_hdr_func_o = gate_info[sel_src].func;
  assign accept = rq_hdr_valid_o && rq_hdr_ready_i;
  assign drop = sel_any && !sel_ok && fault_ready_i;

  // Answer the sources
  assign walk_ready_o = sel[RQ_WALK] && (accept || drop);
  assign fetch_ready_o = sel[RQ_FETCH] && (accept || drop);
  assign rec_hdr_ready_o = sel[RQ_RECORD] && (accept || drop);
  assign rec_drop_o = sel[RQ_RECORD] && drop;
  assign msi_hdr_ready_o = sel[RQ_MSIX] && (accept || drop);
  assign msi_drop_o = sel[RQ_MSIX] && drop;
  assign wr_hdr_ready_o = sel[RQ_WRITE] && (accept || drop);
  assign wr_drop_o = sel[RQ_WRITE] && drop;
  assign read_ready_o = side_pop || (sel[RQ_READ] && (accept || drop));

  // Alternate between reads and writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
      lock_q <= 1'b0;
      lock_sel_q <= '0;
    end else begin
      if ((sel[RQ_READ] || sel[RQ_WRITE]) && (accept || drop)) prefer_write_q <= sel[RQ_READ];
      lock_q <= rq_hdr_valid_o && !rq_hdr_ready_i;
      lock_sel_q <= sel;
    end
  end

  // Read issue, descriptor ends, faults, charges
  always_comb begin
    rd_issue_valid_o = 1'b0;
    rd_issue_o = '0;
    unique case (sel_src)
      RQ_WALK: begin
        rd_issue_o.tag = tag_t'(walk_i.walker);
        rd_issue_o.tclass = TC_WALK;
        rd_issue_o.owner = slot_t'(walk_i.walker);
        rd_issue_o.epoch = pf_epoch_i;
        rd_issue_o.len = req_len_t'(64);
        rd_issue_o.host_lo = {walk_i.addr[11:6], 6'b0};
        rd_issue_o.host_addr = host_addr_t'({walk_i.addr, 6'b0});
      end
      RQ_FETCH: begin
        rd_issue_o.tag = fetch_tag_i;
        rd_issue_o.tclass = TC_FETCH;
        rd_issue_o.func = fetch_i.func;
        rd_issue_o.qnum = fetch_i.qnum;
        rd_issue_o.owner = slot_t'(fetch_i.fetch_id);
        rd_issue_o.epoch = fetch_i.epoch;
        rd_issue_o.len = req_len_t'({fetch_i.count, 5'b0});
        rd_issue_o.host_lo = fetch_i.addr[11:0];
        rd_issue_o.host_addr = fetch_i.addr;
      end
      default: begin
        rd_issue_o.tag = data_tag_i;
        rd_issue_o.tclass = TC_DATA;
        rd_issue_o.func = read_i.func;
        rd_issue_o.qnum = read_i.qnum;
        rd_issue_o.owner = read_i.slot;
        rd_issue_o.epoch = read_i.epoch;
        rd_issue_o.len = read_i.len;
        rd_issue_o.host_lo = read_i.host_addr[11:0];
        rd_issue_o.host_addr = read_i.host_addr;
        rd_issue_o.dev_off = read_i.dev_off;
      end
    endcase
    if (accept && (sel[RQ_WALK] || sel[RQ_FETCH] || sel[RQ_READ])) rd_issue_valid_o = 1'b1;

    // Tell the completion unit about a dropped fetch, so its fetch id comes back with an error
    if (drop && sel[RQ_FETCH]) begin
      rd_issue_valid_o   = 1'b1;
      rd_issue_o.dropped = 1'b1;
    end
  end

  // End a read descriptor at its last request, its marker or its first drop
  always_comb begin
    issued_valid_o = 1'b0;
    issued_o = '{slot: read_i.slot, count: read_i.count, status: read_i.status};
    release_valid_o = 1'b0;
    release_o = '{func: read_i.func, tag: 1'b1, lines: read_i.lines};
    if (side_pop) begin
      issued_valid_o  = read_i.marker && !read_i.void_req && !read_tracked;
      release_valid_o = !read_i.marker;
    end else if (sel[RQ_READ] && accept) begin
      issued_valid_o  = read_i.last;
      issued_o.status = ST_OK;
    end else if (sel[RQ_READ] && drop) begin
      issued_valid_o  = 1'b1;
      issued_o.count  = read_i.count - ReqCountW'(1);
      issued_o.status = ST_GATE_DROP;
      release_valid_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= '0;
      drop_slot_q  <= '0;
    end else begin
      if (side_pop && read_tracked && (read_i.marker || read_i.last)) begin
        drop_valid_q[read_i.func] <= 1'b0;
      end
      if (sel[RQ_READ] && drop && !read_i.last) begin
        drop_valid_q[read_i.func] <= 1'b1;
        drop_slot_q[read_i.func]  <= read_i.slot;
      end
      for (int unsigned f = 0; f < NumFunc; f++) begin
        if (func_scrub_i[f]) drop_valid_q[f] <= 1'b0;
      end
    end
  end

  // Log every header the gate stops
  always_comb begin
    fault_valid_o = drop;
    fault_o = '{
        func: gate_info[sel_src].func,
        qnum: '0,
        kind: FK_GATE_DROP,
        addr: mem_hdr_addr(hdr[sel_src])
    };
    if (sel[RQ_FETCH]) fault_o.qnum = fetch_i.qnum;
    if (sel[RQ_RECORD]) fault_o.qnum = rec_hdr_i.qnum;
    if (sel[RQ_READ]) fault_o.qnum = read_i.qnum;
    if (sel[RQ_WRITE]) fault_o.qnum = wr_hdr_i.qnum;
  end

  // Charge records and MSI-X writes that leave
  assign charge_valid_o = accept && (sel[RQ_RECORD] || sel[RQ_MSIX]);
  assign charge_func_o  = gate_info[sel_src].func;
  logic [9:0] sel_dw_count;
  assign sel_dw_count   = hdr[sel_src][9:0];
  assign charge_bytes_o = ChargeW'({sel_dw_count, 2'b00});

  // Payload
  always_comb begin
    pay_push = 1'b0;
    pay_in   = '{src: PAY_WRITE, beats: wr_hdr_i.beats};
    if (accept && sel[RQ_RECORD]) begin
      pay_push = (rec_hdr_i.beats != '0);
      pay_in   = '{src: PAY_RECORD, beats: rec_hdr_i.beats};
    end else if (accept && sel[RQ_MSIX]) begin
      pay_push = (msi_hdr_i.beats != '0);
      pay_in   = '{src: PAY_MSIX, beats: msi_hdr_i.beats};
    end else if (accept && sel[RQ_WRITE]) begin
      pay_push = (wr_hdr_i.beats != '0);
    end
  end

  bsp_fifo #(
      .Width($bits(pay_entry_t)),
      .Depth(PayDepth)
  ) u_pay_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (pay_push),
      .in_ready_o (pay_in_ready),
      .in_data_i  (pay_in),
      .out_valid_o(pay_valid),
      .out_ready_i(pay_pop),
      .out_data_o (pay_head),
      .count_o    (pay_count)
  );

  // Move beats of the head TLP
  always_comb begin
    rq_data_valid_o = 1'b0;
    rq_data_o = wr_data_i.data;
    rq_data_dw_en_o = wr_data_i.dw_en;
    rec_data_ready_o = 1'b0;
    msi_data_ready_o = 1'b0;
    wr_data_ready_o = 1'b0;
    if (pay_valid) begin
      unique case (pay_head.src)
        PAY_RECORD: begin
          rq_data_valid_o = rec_data_valid_i;
          rq_data_o = rec_data_i.data;
          rq_data_dw_en_o = rec_data_i.dw_en;
          rec_data_ready_o = rq_data_ready_i;
        end
        PAY_MSIX: begin
          rq_data_valid_o = msi_data_valid_i;
          rq_data_o = msi_data_i.data;
          rq_data_dw_en_o = msi_data_i.dw_en;
          msi_data_ready_o = rq_data_ready_i;
        end
        default: begin
          rq_data_valid_o = wr_data_valid_i;
          wr_data_ready_o = rq_data_ready_i;
        end
      endcase
    end
  end

  assign rq_data_last_o = (beat_q == pay_head.beats - BeatCountW'(1));
  assign pay_pop = rq_data_valid_o && rq_data_ready_i && rq_data_last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rq_data_valid_o && rq_data_ready_i) begin
      beat_q <= rq_data_last_o ? '0 : beat_q + BeatCountW'(1);
    end
  end

  assign busy_o = drop_valid_q;

`ifndef SYNTHESIS
  logic source_last;
  always_comb begin
    unique case (pay_head.src)
      PAY_RECORD: source_last = rec_data_i.last;
      PAY_MSIX: source_last = msi_data_i.last;
      default: source_last = wr_data_i.last;
    endcase
  end

  `BSP_ASSERT(RqGateOnEveryHeader, rq_hdr_valid_o && !lock_q |-> gate(gate_info[sel_src],
                                                                      func_bme_i, func_teardown_i))
  `BSP_ASSERT(RqOneSource, $onehot0(sel))
  logic hdr_wait;
  assign hdr_wait = rq_hdr_valid_o && !rq_hdr_ready_i;
  `BSP_ASSERT(RqHdrStable, hdr_wait |=> rq_hdr_valid_o && $stable(rq_hdr_o))
  `BSP_ASSERT_STABLE(RqDataStable, rq_data_valid_o, rq_data_ready_i, rq_data_o)
  `BSP_ASSERT(RqPayRoom, pay_push |-> pay_in_ready)
  `BSP_ASSERT(RqPayLast, rq_data_valid_o |-> source_last == rq_data_last_o)
  `BSP_ASSERT(RqIssuedRoom, issued_valid_o |-> issued_ready_i)
  `BSP_ASSERT(RqFaultRoom, fault_valid_o |-> fault_ready_i)
  `BSP_ASSERT(RqDataTag, rd_issue_valid_o && rd_issue_o.tclass == TC_DATA |-> data_tag_valid_i)
  `BSP_ASSERT(RqFetchTag, rd_issue_valid_o && rd_issue_o.tclass == TC_FETCH |-> fetch_tag_valid_i)
  `BSP_ASSERT(
      RqDataTagRange,
      rd_issue_valid_o && rd_issue_o.tclass == TC_DATA |-> 32'(rd_issue_o.tag) >= FirstDataTag)
  `BSP_ASSERT(RqWalkStable, walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(walk_i))
  `BSP_ASSERT(RqFetchStable, fetch_valid_i && !fetch_ready_o |=> fetch_valid_i && $stable(fetch_i))
  `BSP_ASSERT_STABLE(RqRecStable, rec_hdr_valid_i, rec_hdr_ready_o, rec_hdr_i)
  `BSP_ASSERT_STABLE(RqMsiStable, msi_hdr_valid_i, msi_hdr_ready_o, msi_hdr_i)
  `BSP_ASSERT(RqWrStable, wr_hdr_valid_i && !wr_hdr_ready_o |=> wr_hdr_valid_i && $stable(wr_hdr_i))
  `BSP_ASSERT(RqRecDropReady, rec_drop_o |-> rec_hdr_ready_o)
  `BSP_ASSERT(RqMsiDropReady, msi_drop_o |-> msi_hdr_ready_o)
  `BSP_ASSERT(RqWrDropReady, wr_drop_o |-> wr_hdr_ready_o)
`endif

endmodule
