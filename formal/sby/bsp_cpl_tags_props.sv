// Tag pool proof

module bsp_cpl_tags_props
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Issue
    input logic      fetch_tag_valid_o,
    input tag_t      fetch_tag_o,
    input logic      data_tag_valid_o,
    input tag_t      data_tag_o,
    input logic      issue_valid_i,
    input rd_issue_t issue_i,

    // Intake, sweep and drain
    input logic         rx_write_i,
    input tag_t         rx_write_tag_i,
    input tag_flags_t   rx_flags_i,
    input logic         rx_done_i,
    input tag_t         rx_done_tag_i,
    input logic         rx_fetch_free_i,
    input logic         sweep_valid_i,
    input sweep_event_t sweep_i,
    input logic         drain_end_valid_i,
    input job_end_t     drain_end_i,

    // Table and free lists
    input tag_flags_t [NumTag-1:0]           flags,
    input tag_fixed_t [NumTag-1:0]           fixed,
    input logic                              fetch_push,
    input tag_t                              fetch_push_tag,
    input logic                              data_push,
    input tag_t                              data_push_tag,
    input logic [$clog2(NumFetchTag+1)-1:0] fetch_free,
    input logic [ $clog2(NumDataTag+1)-1:0] data_free,

    // Free list contents
    input logic [$clog2(NumFetchTag+1)-1:0] fetch_fresh,
    input tag_t                             fetch_list[NumFetchTag],
    input logic [   $clog2(NumFetchTag)-1:0] fetch_read,
    input logic [   $clog2(NumFetchTag)-1:0] fetch_write,
    input logic [$clog2(NumFetchTag+1)-1:0] fetch_count,
    input logic [ $clog2(NumDataTag+1)-1:0] data_fresh,
    input tag_t                             data_list[NumDataTag],
    input logic [    $clog2(NumDataTag)-1:0] data_read,
    input logic [    $clog2(NumDataTag)-1:0] data_write,
    input logic [ $clog2(NumDataTag+1)-1:0] data_count
);

  localparam int unsigned FetchCountW = $clog2(NumFetchTag + 1);
  localparam int unsigned DataCountW = $clog2(NumDataTag + 1);

  logic started_q;
  logic [NumTag-1:0] owned_q, quarantined_q;
  logic [NumTag-1:0] freed, timed_out, released;
  logic [FetchCountW-1:0] fetch_owned;
  logic [DataCountW-1:0] data_owned;
  logic init_prev_q;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  always_ff @(posedge clk_i) init_prev_q <= rst_ni && init_done_i;

  // Issue only the offered head, and a walk tag only after its last walk ended
  always_comb begin
    if (started_q && rst_ni) begin
      assume (!init_prev_q || init_done_i);
      if (issue_valid_i) begin
        assume (init_done_i);
        assume (issue_i.tclass != 2'd3);
        if (issue_i.tclass == TC_FETCH) assume (fetch_tag_valid_o && issue_i.tag == fetch_tag_o);
        if (issue_i.tclass == TC_DATA) assume (data_tag_valid_o && issue_i.tag == data_tag_o);
        if (issue_i.tclass == TC_WALK) begin
          assume (issue_i.tag < tag_t'(NumWalkTag) && !owned_q[issue_i.tag]);
        end
      end
    end
  end

  // Intake writes only pending tags, keeps them owned and marks data ready at the end
  always_comb begin
    if (started_q && rst_ni) begin
      if (rx_write_i) begin
        assume (flags[rx_write_tag_i].busy && flags[rx_write_tag_i].pending);
        assume (rx_flags_i.busy && !rx_flags_i.quar);
        assume (rx_flags_i.ready
                == (!rx_flags_i.pending && fixed[rx_write_tag_i].tclass == TC_DATA));
        assume (!(issue_valid_i && issue_i.tag == rx_write_tag_i));
        assume (!(rx_done_i && rx_done_tag_i == rx_write_tag_i));
      end
      if (rx_done_i) begin
        assume (flags[rx_done_tag_i].busy && !flags[rx_done_tag_i].pending
                && !flags[rx_done_tag_i].quar && fixed[rx_done_tag_i].tclass != TC_DATA);
        assume (!(issue_valid_i && issue_i.tag == rx_done_tag_i));
      end
      assume (rx_fetch_free_i == (rx_done_i && fixed[rx_done_tag_i].tclass == TC_FETCH));
    end
  end

  // Sweep times out pending tags and releases quarantined ones, and waits while the intake or
  // the drain ends a request
  always_comb begin
    if (started_q && rst_ni && sweep_valid_i) begin
      assume (sweep_i.timeout != sweep_i.release_tag);
      assume (sweep_i.fixed == fixed[sweep_i.tag]);
      if (sweep_i.timeout) assume (flags[sweep_i.tag].busy && flags[sweep_i.tag].pending);
      if (sweep_i.release_tag) assume (flags[sweep_i.tag].quar && !flags[sweep_i.tag].ready);
      assume (!(issue_valid_i && issue_i.tag == sweep_i.tag));
      assume (!(rx_write_i && rx_write_tag_i == sweep_i.tag));
      assume (!rx_done_i && !drain_end_valid_i);
    end
  end

  // Drain ends only ready data tags
  always_comb begin
    if (started_q && rst_ni && drain_end_valid_i) begin
      assume (flags[drain_end_i.tag].busy && flags[drain_end_i.tag].ready);
      assume (fixed[drain_end_i.tag].tclass == TC_DATA);
      assume (drain_end_i.quar == flags[drain_end_i.tag].quar);
      assume (!(issue_valid_i && issue_i.tag == drain_end_i.tag));
      assume (!(rx_write_i && rx_write_tag_i == drain_end_i.tag));
    end
  end

  // Track owners
  always_comb begin
    for (int unsigned t = 0; t < NumTag; t++) begin
      timed_out[t] = sweep_valid_i && sweep_i.timeout && sweep_i.tag == tag_t'(t);
      released[t] = sweep_valid_i && sweep_i.release_tag && sweep_i.tag == tag_t'(t);
      freed[t] = (rx_done_i && rx_done_tag_i == tag_t'(t)) || released[t]
              || (drain_end_valid_i && !drain_end_i.quar && drain_end_i.tag == tag_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      quarantined_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTag; t++) begin
        if (freed[t]) owned_q[t] <= 1'b0;
        if (issue_valid_i && issue_i.tag == tag_t'(t)) owned_q[t] <= 1'b1;
        if (timed_out[t]) quarantined_q[t] <= 1'b1;
        if (released[t]) quarantined_q[t] <= 1'b0;
      end
    end
  end

  always_comb begin
    fetch_owned = '0;
    data_owned  = '0;
    for (int unsigned t = FirstFetchTag; t < FirstDataTag; t++) begin
      fetch_owned += FetchCountW'(owned_q[t]);
    end
    for (int unsigned t = FirstDataTag; t < NumTag; t++) data_owned += DataCountW'(owned_q[t]);
  end

  // Check ownership and the free lists
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      TagIssueUnowned : assert (!issue_valid_i || !owned_q[issue_i.tag]);
      TagFetchHeadFree : assert (!fetch_tag_valid_o || !owned_q[fetch_tag_o]);
      TagDataHeadFree : assert (!data_tag_valid_o || !owned_q[data_tag_o]);
      TagFetchPushOwned :
      assert (!fetch_push || (owned_q[fetch_push_tag] && fetch_push_tag >= tag_t'(FirstFetchTag)
                              && fetch_push_tag < tag_t'(FirstDataTag)));
      TagDataPushOwned :
      assert (!data_push || (owned_q[data_push_tag] && data_push_tag >= tag_t'(FirstDataTag)));
      TagFetchCount : assert (32'(fetch_free) + 32'(fetch_owned) == NumFetchTag);
      TagDataCount : assert (32'(data_free) + 32'(data_owned) == NumDataTag);
    end
  end

  for (genvar t = 0; t < NumTag; t++) begin : g_tag
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        TagBusyOwned : assert (flags[t].busy == owned_q[t]);
        TagQuarantineHeld : assert (flags[t].quar == quarantined_q[t]);
        TagFreedOnce : assert (!freed[t] || owned_q[t]);
        TagQuarantineNotFreed : assert (!quarantined_q[t] || !freed[t] || released[t]);
      end
    end
  end

  // Count each tag once, owned or in its free list
  logic [NumTag-1:0][5:0] listed;

  always_comb begin
    for (int unsigned t = 0; t < NumTag; t++) listed[t] = '0;
    for (int unsigned t = FirstFetchTag; t < FirstDataTag; t++) begin
      listed[t] = 6'(t >= FirstFetchTag + 32'(fetch_fresh));
      for (int unsigned i = 0; i < NumFetchTag; i++) begin
        if (32'(i) < 32'(fetch_count)
            && fetch_list[(32'(fetch_read) + i) % NumFetchTag] == tag_t'(t)) begin
          listed[t] += 6'd1;
        end
      end
    end
    for (int unsigned t = FirstDataTag; t < NumTag; t++) begin
      listed[t] = 6'(t >= FirstDataTag + 32'(data_fresh));
      for (int unsigned i = 0; i < NumDataTag; i++) begin
        if (32'(i) < 32'(data_count)
            && data_list[(32'(data_read) + i) % NumDataTag] == tag_t'(t)) begin
          listed[t] += 6'd1;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      TagFetchListPointers :
      assert (32'(fetch_write) == (32'(fetch_read) + 32'(fetch_count)) % NumFetchTag);
      TagFetchListRange :
      assert (32'(fetch_count) <= NumFetchTag && 32'(fetch_fresh) <= NumFetchTag);
      TagDataListRange :
      assert (32'(data_count) <= NumDataTag && 32'(data_fresh) <= NumDataTag
              && 32'(data_read) < NumDataTag && 32'(data_write) < NumDataTag);
      TagDataListPointers :
      assert (32'(data_write) == (32'(data_read) + 32'(data_count)) % NumDataTag);
    end
  end

  for (genvar t = 0; t < NumTag; t++) begin : g_listed
    localparam tag_class_e Class = (t < NumWalkTag) ? TC_WALK
                                 : (t < FirstDataTag) ? TC_FETCH : TC_DATA;
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        if (t >= FirstFetchTag) begin
          TagListedOnce : assert (32'(listed[t]) + 32'(owned_q[t]) == 1);
        end
        TagOwnedClass : assert (!owned_q[t] || fixed[t].tclass == Class);
        TagFlagsHeld :
        assert (owned_q[t] || (!flags[t].pending && !flags[t].ready && !flags[t].quar));
        TagQuarantineIdle : assert (!flags[t].quar || !flags[t].pending);
        TagReadyIdle : assert (!flags[t].ready || (!flags[t].pending && Class == TC_DATA));
      end
    end
  end

  // Reach reuse after a quarantine
  logic [NumTag-1:0] reused_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reused_q <= '0;
    else reused_q <= reused_q | released;
  end

  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      TagCoverQuarantineReuse : cover (issue_valid_i && reused_q[issue_i.tag]);
      TagCoverDataFreed : cover (data_push && !released[data_push_tag]);
      TagCoverFetchFreed : cover (fetch_push);
    end
  end

endmodule

bind bsp_cpl_tags bsp_cpl_tags_props u_props (
    .clk_i,
    .rst_ni,
    .init_done_i,
    .fetch_tag_valid_o,
    .fetch_tag_o,
    .data_tag_valid_o,
    .data_tag_o,
    .issue_valid_i,
    .issue_i,
    .rx_write_i,
    .rx_write_tag_i,
    .rx_flags_i,
    .rx_done_i,
    .rx_done_tag_i,
    .rx_fetch_free_i,
    .sweep_valid_i,
    .sweep_i,
    .drain_end_valid_i,
    .drain_end_i,
    .flags         (flags_q),
    .fixed         (fixed_q),
    .fetch_push,
    .fetch_push_tag,
    .data_push,
    .data_push_tag,
    .fetch_free,
    .data_free,
    .fetch_fresh   (u_fetch_pool.fresh_q),
    .fetch_list    (u_fetch_pool.u_returned.mem_q),
    .fetch_read    (u_fetch_pool.u_returned.rd_ptr_q),
    .fetch_write   (u_fetch_pool.u_returned.wr_ptr_q),
    .fetch_count   (u_fetch_pool.u_returned.count_q),
    .data_fresh    (u_data_pool.fresh_q),
    .data_list     (u_data_pool.u_returned.mem_q),
    .data_read     (u_data_pool.u_returned.rd_ptr_q),
    .data_write    (u_data_pool.u_returned.wr_ptr_q),
    .data_count    (u_data_pool.u_returned.count_q)
);
