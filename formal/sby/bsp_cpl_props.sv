// Completion unit ownership proof

module bsp_cpl_props
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_o,

    // Issue
    input logic      fetch_tag_valid_o,
    input tag_t      fetch_tag_o,
    input logic      data_tag_valid_o,
    input tag_t      data_tag_o,
    input logic      rd_issue_valid_i,
    input rd_issue_t rd_issue_i,

    // Completions in
    input logic   rc_valid_i,
    input logic   rc_ready_o,
    input logic   rc_sop_i,
    input logic   rc_eop_i,
    input hdr_t   rc_hdr_i,
    input func_t  rc_func_i,
    input lanes_t rc_dw_en_i,
    input data_t  rc_data_i,

    // Deliveries
    input logic       walk_cpl_valid_o,
    input walk_cpl_t  walk_cpl_o,
    input logic       fetch_cpl_valid_o,
    input fetch_cpl_t fetch_cpl_o,
    input logic       h2d_done_valid_o,
    input req_done_t  h2d_done_o,

    // AXI handshakes
    input logic axi_awvalid_o,
    input logic axi_awready_i,
    input logic axi_bvalid_i,
    input logic axi_bready_o,

    // Intake check
    input logic  rx_accept,
    input logic  rx_check,
    input tag_t  rx_tag,
    input func_t rx_func,

    // Tag table and lines
    input logic  [NumTag-1:0] tag_busy,
    input logic               tag_freed_rx,
    input tag_t               tag_freed_rx_tag,
    input logic               drain_end_valid,
    input job_end_t           drain_end,
    input logic               sweep_valid,
    input sweep_event_t       sweep_event,
    input logic               line_new,
    input line_t              line_alloc,
    input logic               line_free,
    input line_t              line_freed,
    input logic  [LinesPerTag-1:0] line_group_free,
    input line_t [LinesPerTag-1:0] line_group_freed
);

  localparam int unsigned ReadCountW = TagCountW;
  localparam int unsigned BurstCountW = 4;

  logic started_q;
  cpl_hdr_t rc_header;
  logic [10:0] rc_length_dw;
  logic rc_held_q;
  logic [NumTag-1:0] owned_q, quarantined_q, freed;
  func_t [NumTag-1:0] owner_func_q;
  logic [NumWalker-1:0] walk_open_q;
  logic [NumFetchTag-1:0] fetch_open_q;
  logic [NumSlot-1:0][ReadCountW-1:0] reads_open_q;
  logic [BurstCountW-1:0] bursts_open_q;
  logic [NumLine-1:0] line_owned_q;
  logic [FetchIdW-1:0] issue_fetch_id;
  logic issue_take;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Issue offered tags, one walk per walker and reads of legal shape
  assign issue_fetch_id = rd_issue_i.owner[FetchIdW-1:0];
  assign issue_take = rd_issue_valid_i && !rd_issue_i.dropped;

  always_comb begin
    if (started_q && rst_ni && rd_issue_valid_i) begin
      assume (init_done_o);
      assume (!rd_issue_i.dropped || rd_issue_i.tclass == TC_FETCH);
      unique case (rd_issue_i.tclass)
        TC_WALK: begin
          assume (rd_issue_i.tag < tag_t'(NumWalkTag) && !walk_open_q[walker_t'(rd_issue_i.tag)]);
          assume (rd_issue_i.len == req_len_t'(64) && rd_issue_i.host_lo[5:0] == '0);
        end
        TC_FETCH: begin
          assume (fetch_tag_valid_o && rd_issue_i.tag == fetch_tag_o);
          assume (!fetch_open_q[issue_fetch_id]);
          assume (rd_issue_i.len[4:0] == '0 && rd_issue_i.len != '0);
          assume (rd_issue_i.host_lo[4:0] == '0);
          assume ({2'b0, rd_issue_i.host_lo[7:0]} + rd_issue_i.len <= req_len_t'(256));
        end
        TC_DATA: begin
          assume (data_tag_valid_o && rd_issue_i.tag == data_tag_o);
          assume (rd_issue_i.len != '0);
          assume ({1'b0, rd_issue_i.host_lo[8:0]} + rd_issue_i.len <= req_len_t'(512));
          assume (reads_open_q[rd_issue_i.owner] != '1);
        end
        default: assume (1'b0);
      endcase
    end
  end

  // Send single-beat completions, held until taken
  assign rc_header = cpl_hdr_t'(rc_hdr_i);
  assign rc_length_dw = (rc_header.dw0.length == '0) ? 11'd1024 : {1'b0, rc_header.dw0.length};

  always_ff @(posedge clk_i) rc_held_q <= rst_ni && rc_valid_i && !rc_ready_o;

  hdr_t rc_prev_hdr_q;
  func_t rc_prev_func_q;
  lanes_t rc_prev_dw_en_q;
  data_t rc_prev_data_q;
  always_ff @(posedge clk_i) begin
    rc_prev_hdr_q   <= rc_hdr_i;
    rc_prev_func_q  <= rc_func_i;
    rc_prev_dw_en_q <= rc_dw_en_i;
    rc_prev_data_q  <= rc_data_i;
  end

  always_comb begin
    if (started_q && rst_ni && rc_valid_i) begin
      assume (rc_sop_i && rc_eop_i);
      assume (11'(rc_header.lower_addr[5:2]) + rc_length_dw <= 11'(NumLane));
      if (rc_held_q) begin
        assume (rc_hdr_i == rc_prev_hdr_q && rc_func_i == rc_prev_func_q);
        assume (rc_dw_en_i == rc_prev_dw_en_q && rc_data_i == rc_prev_data_q);
      end
    end
    if (started_q && rst_ni && rc_held_q) assume (rc_valid_i);
  end

  // Answer only bursts that were sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bursts_open_q <= '0;
    else begin
      bursts_open_q <= bursts_open_q + BurstCountW'(axi_awvalid_o && axi_awready_i)
                     - BurstCountW'(axi_bvalid_i && axi_bready_o);
    end
  end

  always_comb begin
    if (started_q && rst_ni && axi_bvalid_i) assume (bursts_open_q != '0);
  end

  // Track tags, walks, fetches and data reads
  always_comb begin
    for (int unsigned t = 0; t < NumTag; t++) begin
      freed[t] = (tag_freed_rx && tag_freed_rx_tag == tag_t'(t))
              || (sweep_valid && sweep_event.release_tag && sweep_event.tag == tag_t'(t))
              || (drain_end_valid && !drain_end.quar && drain_end.tag == tag_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      quarantined_q <= '0;
      owner_func_q <= '0;
      walk_open_q <= '0;
      fetch_open_q <= '0;
      reads_open_q <= '0;
      line_owned_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTag; t++) begin
        if (freed[t]) owned_q[t] <= 1'b0;
        if (sweep_valid && sweep_event.timeout && sweep_event.tag == tag_t'(t)) begin
          quarantined_q[t] <= 1'b1;
        end
        if (freed[t]) quarantined_q[t] <= 1'b0;
      end
      if (issue_take) begin
        owned_q[rd_issue_i.tag] <= 1'b1;
        owner_func_q[rd_issue_i.tag] <= rd_issue_i.func;
      end

      for (int unsigned w = 0; w < NumWalker; w++) begin
        if (walk_cpl_valid_o && walk_cpl_o.walker == walker_t'(w)) walk_open_q[w] <= 1'b0;
      end
      if (rd_issue_valid_i && rd_issue_i.tclass == TC_WALK) walk_open_q[walker_t'(rd_issue_i.tag)] <= 1'b1;

      for (int unsigned i = 0; i < NumFetchTag; i++) begin
        if (fetch_cpl_valid_o && fetch_cpl_o.last && fetch_cpl_o.fetch_id == FetchIdW'(i)) begin
          fetch_open_q[i] <= 1'b0;
        end
      end
      if (rd_issue_valid_i && rd_issue_i.tclass == TC_FETCH) fetch_open_q[issue_fetch_id] <= 1'b1;

      for (int unsigned s = 0; s < NumSlot; s++) begin
        reads_open_q[s] <= reads_open_q[s]
            + ReadCountW'(rd_issue_valid_i && rd_issue_i.tclass == TC_DATA
                          && rd_issue_i.owner == slot_t'(s))
            - ReadCountW'(h2d_done_valid_o && h2d_done_o.slot == slot_t'(s));
      end

      if (line_free) line_owned_q[line_freed] <= 1'b0;
      for (int unsigned i = 0; i < LinesPerTag; i++) begin
        if (line_group_free[i]) line_owned_q[line_group_freed[i]] <= 1'b0;
      end
      if (line_new) line_owned_q[line_alloc] <= 1'b1;
    end
  end

  // Check ownership and deliveries
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      CplIssueUnowned : assert (!issue_take || !owned_q[rd_issue_i.tag]);
      CplAcceptOwned :
      assert (!(rx_check && rx_accept)
              || (owned_q[rx_tag] && !quarantined_q[rx_tag] && owner_func_q[rx_tag] == rx_func));
      CplWalkDelivery : assert (!walk_cpl_valid_o || walk_open_q[walk_cpl_o.walker]);
      CplFetchDelivery : assert (!fetch_cpl_valid_o || fetch_open_q[fetch_cpl_o.fetch_id]);
      CplDataDone : assert (!h2d_done_valid_o || reads_open_q[h2d_done_o.slot] != '0);
      CplLineAllocFree : assert (!line_new || !line_owned_q[line_alloc]);
      CplLineFreeOwned : assert (!line_free || line_owned_q[line_freed]);
    end
  end

  for (genvar i = 0; i < LinesPerTag; i++) begin : g_group
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        CplLineGroupFreeOwned :
        assert (!line_group_free[i] || line_owned_q[line_group_freed[i]]);
      end
    end
  end

  for (genvar t = 0; t < NumTag; t++) begin : g_tag
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        CplBusyOwned : assert (tag_busy[t] == owned_q[t]);
        CplFreedOnce : assert (!freed[t] || owned_q[t]);
      end
    end
  end

  // Reach deliveries, a refused completion and a reused tag
  logic [NumTag-1:0] used_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) used_q <= '0;
    else used_q <= used_q | freed;
  end

  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      CplCoverWalk : cover (walk_cpl_valid_o);
      CplCoverFetchLast : cover (fetch_cpl_valid_o && fetch_cpl_o.last);
      CplCoverDataDone : cover (h2d_done_valid_o);
      CplCoverRefused : cover (rx_check && !rx_accept && rx_tag >= tag_t'(FirstDataTag));
      CplCoverTagReuse : cover (rd_issue_valid_i && used_q[rd_issue_i.tag]);
    end
  end

endmodule

bind bsp_cpl bsp_cpl_props u_props (
    .clk_i,
    .rst_ni,
    .init_done_o,
    .fetch_tag_valid_o,
    .fetch_tag_o,
    .data_tag_valid_o,
    .data_tag_o,
    .rd_issue_valid_i,
    .rd_issue_i,
    .rc_valid_i,
    .rc_ready_o,
    .rc_sop_i,
    .rc_eop_i,
    .rc_hdr_i,
    .rc_func_i,
    .rc_dw_en_i,
    .rc_data_i,
    .walk_cpl_valid_o,
    .walk_cpl_o,
    .fetch_cpl_valid_o,
    .fetch_cpl_o,
    .h2d_done_valid_o,
    .h2d_done_o,
    .axi_awvalid_o,
    .axi_awready_i,
    .axi_bvalid_i,
    .axi_bready_o,
    .rx_accept       (u_rx.accept),
    .rx_check        (u_rx.s1_valid_q && u_rx.s1_sop_q && u_rx.advance),
    .rx_tag          (u_rx.s1_tag_q),
    .rx_func         (u_rx.s1_func_q),
    .tag_busy        (tag_busy),
    .tag_freed_rx    (rx_done),
    .tag_freed_rx_tag(rx_done_tag),
    .drain_end_valid (drain_end_valid),
    .drain_end       (drain_end),
    .sweep_valid     (sweep_valid),
    .sweep_event     (sweep_event),
    .line_new        (u_buffer.new_fire),
    .line_alloc      (u_buffer.alloc_line),
    .line_free       (line_free),
    .line_freed      (free_line),
    .line_group_free (group_free),
    .line_group_freed(group_free_line)
);
