// Device-to-host write path

`include "bsp_assert.svh"

module bsp_wr
  import bsp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Function state
    input func_mask_t               func_teardown_i,
    input func_mask_t               func_teardown_start_i,
    input aperture_t  [NumFunc-1:0] aperture_i,
    input func_mask_t               epoch_i,

    // Write requests from the scheduler
    input  logic    wr_req_valid_i,
    output logic    wr_req_ready_o,
    input  wr_req_t wr_req_i,

    // Headers and payload to RQ
    output logic     wr_hdr_valid_o,
    input  logic     wr_hdr_ready_i,
    output rq_hdr_t  wr_hdr_o,
    input  logic     wr_drop_i,
    output logic     wr_data_valid_o,
    input  logic     wr_data_ready_i,
    output rq_beat_t wr_data_o,

    // Per-TLP acceptance
    output logic      d2h_done_valid_o,
    output req_done_t d2h_done_o,

    // AXI read channels
    output logic                   axi_arvalid_o,
    input  logic                   axi_arready_i,
    output logic      [AxiIdW-1:0] axi_arid_o,
    output dev_addr_t              axi_araddr_o,
    output logic      [       7:0] axi_arlen_o,
    output logic      [       2:0] axi_arsize_o,
    output logic      [       1:0] axi_arburst_o,
    input  logic                   axi_rvalid_i,
    output logic                   axi_rready_o,
    input  logic      [AxiIdW-1:0] axi_rid_i,
    input  data_t                  axi_rdata_i,
    input  logic      [       1:0] axi_rresp_i,
    input  logic                   axi_rlast_i,

    // Holdings
    output func_mask_t old_busy_o,
    output func_mask_t func_busy_o,

    // Faults
    output logic   fault_valid_o,
    output fault_t fault_o
);

  localparam int unsigned StageW = $clog2(StageLines);
  localparam int unsigned BankDepth = StageLines / 2;
  localparam int unsigned UsedW = StageW + 1;
  localparam int unsigned HoldW = 7;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned EmitDepth = 16;
  localparam int unsigned FlightW = $clog2(EmitDepth + 1);

  // Request as it moves through the path
  typedef struct packed {
    func_t func;
    queue_t qnum;
    slot_t slot;
    logic epoch;
    func_t xfunc;
    logic write_ok;
    host_addr_t host_addr;
    dev_off_t dev_off;
    req_len_t len;
    logic [BeatCountW-1:0] out_beats;
  } job_t;

  // Request waiting for read data
  typedef struct packed {
    job_t job;
    logic failed;
    logic dropped;
    logic [BeatCountW-1:0] in_beats;
    logic [BeatCountW-1:0] first_beats;
    logic [5:0] shift;
    logic skip;
    logic direct;
  } read_job_t;

  // Request ready to leave
  typedef struct packed {
    job_t job;
    logic staged;
    status_e status;
  } emit_job_t;

  // Lines the payload streamer reads or skips
  typedef struct packed {
    logic send;
    logic [BeatCountW-1:0] beats;
    logic [5:0] first_lane_byte;
    logic [5:0] last_lane_byte;
  } data_job_t;

  logic [HoldW-1:0] held_q[NumFunc][2];
  logic [UsedW-1:0] used_q;
  logic accept;
  job_t accept_job;
  logic [10:0] host_span;

  // Lines a request occupies, on the host alignment
  assign host_span = 11'(wr_req_i.host_addr[5:0]) + 11'(wr_req_i.len) + 11'd63;
  assign accept_job = '{
          func: wr_req_i.func,
          qnum: wr_req_i.qnum,
          slot: wr_req_i.slot,
          epoch: wr_req_i.epoch,
          xfunc: wr_req_i.xfunc,
          write_ok: wr_req_i.write_ok,
          host_addr: wr_req_i.host_addr,
          dev_off: wr_req_i.dev_off,
          len: wr_req_i.len,
          out_beats: BeatCountW'(host_span >> 6)
      };

  // Accept while a whole request of the largest size still fits
  logic in_fifo_ready, in_fifo_valid, in_fifo_pop;
  job_t in_fifo_job;

  assign wr_req_ready_o = init_done_o && in_fifo_ready
                          && (used_q <= UsedW'(StageLines - MaxReqBeats));
  assign accept = wr_req_valid_i && wr_req_ready_o;

  bsp_fifo #(
      .Width($bits(job_t)),
      .Depth(QueueDepth)
  ) u_in_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (in_fifo_ready),
      .in_data_i  (accept_job),
      .out_valid_o(in_fifo_valid),
      .out_ready_i(in_fifo_pop),
      .out_data_o (in_fifo_job),
      .count_o    ()
  );

  // Check stage one: sums
  logic sum_valid_q;
  job_t sum_job_q;
  logic [DevAddrW+1:0] sum_end_q;
  dev_addr_t sum_axi_addr_q;
  dev_addr_t sum_size_q;
  logic sum_ready;

  assign in_fifo_pop = in_fifo_valid && sum_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else if (sum_ready) begin
      sum_valid_q <= in_fifo_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fifo_pop) begin
      sum_job_q <= in_fifo_job;
      sum_end_q <= (DevAddrW + 2)'(in_fifo_job.dev_off) + (DevAddrW + 2)'(in_fifo_job.len);
      sum_axi_addr_q <= aperture_i[in_fifo_job.func].base + in_fifo_job.dev_off[DevAddrW-1:0];
      sum_size_q <= aperture_i[in_fifo_job.func].size;
    end
  end

  // Check stage two: aperture and burst shape
  logic chk_valid_q;
  read_job_t chk_job_q;
  logic [DevAddrW-1:6] chk_axi_addr_q;
  logic [BeatCountW-1:0] chk_first_beats_q;
  logic chk_ready;
  logic [6:0] lines_to_page;
  logic [BeatCountW-1:0] in_beats;
  logic [BeatCountW-1:0] first_beats;
  logic delta_neg;

  assign sum_ready = !sum_valid_q || chk_ready;
  assign in_beats = BeatCountW'((11'(sum_axi_addr_q[5:0]) + 11'(sum_job_q.len) + 11'd63) >> 6);
  assign lines_to_page = 7'd64 - 7'(sum_axi_addr_q[11:6]);
  assign first_beats = (7'(in_beats) <= lines_to_page) ? in_beats : BeatCountW'(lines_to_page);
  assign delta_neg = (sum_axi_addr_q[5:0] < sum_job_q.host_addr[5:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
    end else if (chk_ready) begin
      chk_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q && chk_ready) begin
      chk_job_q.job <= sum_job_q;
      chk_job_q.failed <= (sum_end_q > (DevAddrW + 2)'(sum_size_q));
      chk_job_q.dropped <= 1'b0;
      chk_job_q.in_beats <= in_beats;
      chk_job_q.first_beats <= first_beats;
      chk_job_q.shift <= sum_axi_addr_q[5:0] - sum_job_q.host_addr[5:0];
      chk_job_q.skip <= !delta_neg;
      chk_job_q.direct <= (sum_axi_addr_q[5:0] == sum_job_q.host_addr[5:0]);
      chk_axi_addr_q <= sum_axi_addr_q[DevAddrW-1:6];
      chk_first_beats_q <= first_beats;
    end
  end

  // Address issue, up to two bursts split at device 4 KiB
  logic ar_busy_q;
  read_job_t ar_job_q;
  logic ar_split_q;
  logic ar_second_q;
  logic [7:0] ar_second_len_q;
  logic [DevAddrW-1:12] ar_second_page_q;
  logic ar_shown_q;
  logic ar_teardown_q;
  logic ar_valid_q;
  logic rd_fifo_ready;
  logic chk_take;
  logic ar_live, ar_cut, ar_fire, ar_last, ar_done;
  logic ar_busy_next, ar_failed_next, ar_shown_next, ar_teardown_next;
  logic rd_push, end_ready;
  read_job_t ar_out;
  logic [FlightW-1:0] flight_q;
  logic emit_pop;

  // Start a read only when the emit queue can take every request already past this point. A
  // request whose data has all arrived then always leaves the read stage, so the AXI read data
  // channel never waits on RQ.
  assign chk_take  = chk_valid_q && rd_fifo_ready && !ar_busy_q
                     && (flight_q != FlightW'(EmitDepth));
  assign chk_ready = !chk_valid_q || chk_take;

  // Present no burst of a function in teardown. A burst once presented stays until taken, as AXI
  // requires, so the check is made only before its first cycle. ARVALID leaves a flop, so the
  // teardown bit of the burst is looked up a cycle ahead from the teardown and its start.
  assign ar_live = ar_busy_q && !ar_job_q.failed;
  assign ar_cut = ar_live && !ar_shown_q && ar_teardown_q;
  assign axi_arvalid_o = ar_valid_q;
  assign ar_fire = axi_arvalid_o && axi_arready_i;
  assign ar_last = !ar_split_q || ar_second_q;
  assign ar_done = ar_busy_q && (ar_job_q.failed || ar_cut || (ar_fire && ar_last));

  // Form the next state of the burst on AR
  always_comb begin
    func_t func;
    func = chk_take ? chk_job_q.job.func : ar_job_q.job.func;
    ar_busy_next = chk_take || (ar_busy_q && !ar_done);
    ar_failed_next = chk_take ? chk_job_q.failed : ar_job_q.failed;
    ar_shown_next = axi_arvalid_o && !axi_arready_i;
    ar_teardown_next = func_teardown_i[func] || func_teardown_start_i[func];
  end

  // Drop a request cut before its first burst
  always_comb begin
    ar_out = ar_job_q;
    if (ar_cut && !ar_second_q) ar_out.dropped = 1'b1;
  end

  // Pass a request to the read stage when its first burst is taken, so the read data of that
  // burst is accepted while the second address waits for the subordinate. A request that issues
  // nothing passes when it leaves the address stage.
  assign rd_push = ar_busy_q && !ar_second_q && (ar_fire || ar_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_busy_q <= 1'b0;
      ar_split_q <= 1'b0;
      ar_second_q <= 1'b0;
      ar_second_len_q <= '0;
      ar_second_page_q <= '0;
      ar_shown_q <= 1'b0;
      ar_teardown_q <= 1'b0;
      ar_valid_q <= 1'b0;
      axi_araddr_o <= '0;
      axi_arlen_o <= '0;
    end else begin
      ar_shown_q <= ar_shown_next;
      ar_teardown_q <= ar_teardown_next;
      ar_valid_q <= ar_shown_next
                    || (ar_busy_next && !ar_failed_next && !ar_teardown_next);
      ar_busy_q <= ar_busy_next;
      if (chk_take) begin
        ar_split_q <= (chk_first_beats_q != chk_job_q.in_beats);
        ar_second_q <= 1'b0;
        ar_second_len_q <= 8'(chk_job_q.in_beats) - 8'(chk_first_beats_q) - 8'd1;
        ar_second_page_q <= chk_axi_addr_q[DevAddrW-1:12] + 1'b1;
        axi_araddr_o <= {chk_axi_addr_q, 6'b0};
        axi_arlen_o <= 8'(chk_first_beats_q - 1'b1);
      end else if (ar_fire && !ar_last) begin
        ar_second_q  <= 1'b1;
        axi_araddr_o <= {ar_second_page_q, 12'b0};
        axi_arlen_o  <= ar_second_len_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_take) ar_job_q <= chk_job_q;
  end

  // Count requests from read start to emit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flight_q <= '0;
    else flight_q <= flight_q + FlightW'(chk_take) - FlightW'(emit_pop);
  end

  assign axi_arid_o = '0;
  assign axi_arsize_o = 3'd6;
  assign axi_arburst_o = 2'b01;

  // Requests waiting for read data, in issue order
  logic rd_valid, rd_pop;
  read_job_t rd_job;

  bsp_fifo #(
      .Width($bits(read_job_t)),
      .Depth(QueueDepth)
  ) u_rd_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (rd_push),
      .in_ready_o (rd_fifo_ready),
      .in_data_i  (ar_out),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_job),
      .count_o    ()
  );

  // Record how each request left the address stage, in the same order. A set bit means teardown
  // cut the second burst, so only the first burst's data comes.
  logic end_valid, end_cut;

  bsp_fifo #(
      .Width(1),
      .Depth(QueueDepth)
  ) u_end_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (ar_done),
      .in_ready_o (end_ready),
      .in_data_i  (ar_cut && ar_second_q),
      .out_valid_o(end_valid),
      .out_ready_i(rd_pop),
      .out_data_o (end_cut),
      .count_o    ()
  );

  // Realign read data to the host alignment
  logic [BeatCountW-1:0] in_count_q, out_count_q;
  data_t prev_q;
  logic rd_err_q;
  logic flush;
  logic beat_in;
  logic stage_write;
  data_t stage_wdata;
  logic [StageW-1:0] wr_line_q;
  logic emit_fifo_ready;
  logic [2*DataW-1:0] window;
  logic rd_done;
  status_e rd_status;
  logic [BeatCountW-1:0] in_count_next, out_count_next;
  logic rd_err_now;
  logic rd_unread;
  logic rd_cut;
  logic [BeatCountW-1:0] rd_in_beats;

  // Expect every beat until the second burst is known to be cut
  assign rd_unread = rd_job.failed || rd_job.dropped;
  assign rd_cut = end_valid && end_cut;
  assign rd_in_beats = rd_cut ? rd_job.first_beats : rd_job.in_beats;
  assign flush = rd_valid && !rd_unread && (in_count_q == rd_in_beats)
                 && (out_count_q != rd_job.job.out_beats);
  assign axi_rready_o = rd_valid && !rd_unread && (in_count_q != rd_in_beats);
  assign beat_in = axi_rvalid_i && axi_rready_o;
  assign window = {(flush ? data_t'('0) : axi_rdata_i), prev_q};
  assign stage_wdata = rd_job.direct ? axi_rdata_i : data_t'(window >> {rd_job.shift, 3'b000});
  assign stage_write = flush
                       || (beat_in && (in_count_q != '0 || !rd_job.skip || rd_job.direct));

  // End a request in the cycle of its last staging write, so the next one streams on
  assign in_count_next = in_count_q + BeatCountW'(beat_in);
  assign out_count_next = out_count_q + BeatCountW'(stage_write);
  assign rd_err_now = rd_err_q || (beat_in && axi_rresp_i[1]);
  assign rd_done = rd_valid && end_valid && emit_fifo_ready
                   && (rd_unread || ((in_count_next == rd_in_beats)
                                         && (out_count_next == rd_job.job.out_beats)));
  assign rd_pop = rd_done;
  always_comb begin
    if (rd_job.failed) rd_status = ST_APERTURE;
    else if (rd_job.dropped || rd_cut) rd_status = ST_GATE_DROP;
    else if (rd_err_now) rd_status = ST_AXI_ERR;
    else rd_status = ST_OK;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
      rd_err_q <= 1'b0;
      wr_line_q <= '0;
    end else begin
      if (rd_done) begin
        in_count_q <= '0;
        out_count_q <= '0;
        rd_err_q <= 1'b0;
      end else begin
        if (beat_in) begin
          in_count_q <= in_count_q + 1'b1;
          if (axi_rresp_i == 2'b10 || axi_rresp_i == 2'b11) rd_err_q <= 1'b1;
        end
        if (stage_write) out_count_q <= out_count_q + 1'b1;
      end
      if (stage_write) wr_line_q <= wr_line_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_in) prev_q <= axi_rdata_i;
  end

  // Requests ready to leave
  logic emit_valid;
  emit_job_t emit_job;

  bsp_fifo #(
      .Width($bits(emit_job_t)),
      .Depth(EmitDepth)
  ) u_emit_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (rd_done),
      .in_ready_o (emit_fifo_ready),
      .in_data_i  (emit_job_t'{job: rd_job.job, staged: !rd_unread, status: rd_status}),
      .out_valid_o(emit_valid),
      .out_ready_i(emit_pop),
      .out_data_o (emit_job),
      .count_o    ()
  );

  // Present headers; failed and torn-down requests leave without one
  logic data_fifo_ready;
  logic emit_silent;
  logic hdr_take;
  logic hdr_offered_q;
  logic [5:0] last_byte;
  data_job_t emit_data_job;

  // A header already offered stays until taken, and the RQ gate drops it if it must
  assign emit_silent = (emit_job.status != ST_OK)
                       || (func_teardown_i[emit_job.job.func] && !hdr_offered_q);
  assign wr_hdr_valid_o = emit_valid && !emit_silent && data_fifo_ready;
  assign hdr_take = wr_hdr_valid_o && wr_hdr_ready_i;
  assign emit_pop = emit_valid && data_fifo_ready && (emit_silent || wr_hdr_ready_i);
  assign last_byte = emit_job.job.host_addr[5:0] + 6'(emit_job.job.len) - 6'd1;

  assign wr_hdr_o = '{
          hdr: mem_hdr(emit_job.job.host_addr, 13'(emit_job.job.len), 1'b1, 8'h00),
          func: emit_job.job.func,
          qnum: emit_job.job.qnum,
          translated: 1'b1,
          xfunc: emit_job.job.xfunc,
          perm_ok: emit_job.job.write_ok,
          epoch: emit_job.job.epoch,
          beats: emit_job.job.out_beats
      };

  assign emit_data_job = '{
          send: hdr_take && !wr_drop_i,
          beats: emit_job.staged ? emit_job.job.out_beats : '0,
          first_lane_byte: emit_job.job.host_addr[5:0],
          last_lane_byte: last_byte
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hdr_offered_q <= 1'b0;
    else hdr_offered_q <= wr_hdr_valid_o && !wr_hdr_ready_i;
  end

  // Report every request once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2h_done_valid_o <= 1'b0;
      d2h_done_o <= '0;
      fault_valid_o <= 1'b0;
      fault_o <= '0;
    end else begin
      d2h_done_valid_o <= emit_pop;
      d2h_done_o.slot  <= emit_job.job.slot;
      if (emit_job.status != ST_OK) d2h_done_o.status <= emit_job.status;
      else if (emit_silent || wr_drop_i) d2h_done_o.status <= ST_GATE_DROP;
      else d2h_done_o.status <= ST_OK;
      fault_valid_o <= emit_pop && (emit_job.status != ST_OK) && (emit_job.status != ST_GATE_DROP);
      fault_o.func  <= emit_job.job.func;
      fault_o.qnum  <= emit_job.job.qnum;
      fault_o.kind  <= (emit_job.status == ST_APERTURE) ? FK_APERTURE : FK_AXI_RD;
      fault_o.addr  <= host_addr_t'(emit_job.job.dev_off[DevAddrW-1:0]);
    end
  end

  // Lines to send or skip, in order
  logic data_valid, data_pop;
  data_job_t data_job;

  bsp_fifo #(
      .Width($bits(data_job_t)),
      .Depth(QueueDepth)
  ) u_data_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (emit_pop),
      .in_ready_o (data_fifo_ready),
      .in_data_i  (emit_data_job),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_job),
      .count_o    ()
  );

  // Read staging lines for the payload
  logic [StageW-1:0] rd_line_q;
  logic [BeatCountW-1:0] beat_q;
  logic stage_read;
  logic skip_lines;
  logic read_pending_q;
  logic [1:0] out_count;
  logic out_ready;
  logic out_valid;
  rq_beat_t out_beat;
  logic bank_clash;
  lanes_t read_lanes;
  logic read_last;
  logic read_first;
  lanes_t pending_lanes_q;
  logic pending_last_q;
  data_t stage_rdata;
  data_t [1:0] bank_rdata;
  logic pending_bank_q;

  assign bank_clash = stage_write && (wr_line_q[0] == rd_line_q[0]);
  assign skip_lines = data_valid && !data_job.send;
  assign read_first = (beat_q == '0);
  assign read_last = (beat_q == data_job.beats - 1'b1);
  assign stage_read = data_valid && data_job.send && !bank_clash
                      && ((3'(out_count) + 3'(read_pending_q)) < 3'd3);
  assign data_pop = skip_lines || (stage_read && read_last);

  // Mark the lanes that carry payload
  always_comb begin
    for (int lane = 0; lane < NumLane; lane++) begin
      read_lanes[lane] = 1'b1;
      if (read_first && (lane < int'(data_job.first_lane_byte[5:2]))) read_lanes[lane] = 1'b0;
      if (read_last && (lane > int'(data_job.last_lane_byte[5:2]))) read_lanes[lane] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_line_q <= '0;
      beat_q <= '0;
      read_pending_q <= 1'b0;
      pending_lanes_q <= '0;
      pending_last_q <= 1'b0;
      pending_bank_q <= 1'b0;
    end else begin
      read_pending_q <= stage_read;
      if (skip_lines) begin
        rd_line_q <= rd_line_q + StageW'(data_job.beats);
      end else if (stage_read) begin
        rd_line_q <= rd_line_q + 1'b1;
        beat_q <= read_last ? '0 : beat_q + 1'b1;
        pending_lanes_q <= read_lanes;
        pending_last_q <= read_last;
        pending_bank_q <= rd_line_q[0];
      end
    end
  end

  // Staging banks, even and odd lines
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_write, bank_read;

    assign bank_write = stage_write && (wr_line_q[0] == 1'(bank));
    assign bank_read  = stage_read && (rd_line_q[0] == 1'(bank));

    bsp_ram_1p #(
        .Width(DataW),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i,
        .req_i  (bank_write || bank_read),
        .write_i(bank_write),
        .addr_i (bank_write ? wr_line_q[StageW-1:1] : rd_line_q[StageW-1:1]),
        .wdata_i(stage_wdata),
        .rdata_o(bank_rdata[bank])
    );
  end

  assign stage_rdata = bank_rdata[pending_bank_q];

  // Payload skid buffer
  bsp_fifo #(
      .Width($bits(rq_beat_t)),
      .Depth(3)
  ) u_out_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_ready),
      .in_data_i  (rq_beat_t'{data: stage_rdata, dw_en: pending_lanes_q, last: pending_last_q}),
      .out_valid_o(out_valid),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (out_beat),
      .count_o    (out_count)
  );

  assign wr_data_valid_o = out_valid;
  assign wr_data_o = out_beat;

  // Count reserved staging lines
  logic [UsedW-1:0] freed;

  assign freed = (skip_lines ? UsedW'(data_job.beats) : UsedW'(stage_read))
                 + ((rd_done && rd_unread) ? UsedW'(rd_job.job.out_beats) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + (accept ? UsedW'(accept_job.out_beats) : '0) - freed;
    end
  end

  // Count requests held per function and epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int func = 0; func < NumFunc; func++) begin
        held_q[func][0] <= '0;
        held_q[func][1] <= '0;
      end
    end else begin
      for (int func = 0; func < NumFunc; func++) begin
        for (int epoch = 0; epoch < 2; epoch++) begin
          logic inc, dec;
          inc = accept && (accept_job.func == func_t'(func)) && (accept_job.epoch == 1'(epoch));
          dec = emit_pop && (emit_job.job.func == func_t'(func))
                && (emit_job.job.epoch == 1'(epoch));
          if (inc && !dec) held_q[func][epoch] <= held_q[func][epoch] + 1'b1;
          else if (dec && !inc) held_q[func][epoch] <= held_q[func][epoch] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int func = 0; func < NumFunc; func++) begin
      func_busy_o[func] = (held_q[func][0] != '0) || (held_q[func][1] != '0);
      old_busy_o[func]  = (held_q[func][!epoch_i[func]] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_done_o <= 1'b0;
    else init_done_o <= 1'b1;
  end

  // Checks
  `BSP_ASSERT_STABLE(ArStable, axi_arvalid_o, axi_arready_i, {axi_araddr_o, axi_arlen_o})
  `BSP_ASSERT_STABLE(HdrStable, wr_hdr_valid_o, wr_hdr_ready_i, wr_hdr_o)
  `BSP_ASSERT_STABLE(DataStable, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `BSP_ASSERT(UsedInRange, used_q <= UsedW'(StageLines))
  `BSP_ASSERT(ReqLenLegal,
              wr_req_valid_i |-> (wr_req_i.len != '0) && (wr_req_i.len <= req_len_t'(MaxReqBytes)))
  `BSP_ASSERT(ReqNoPageCross,
              wr_req_valid_i |-> ((13'(wr_req_i.host_addr[11:0]) + 13'(wr_req_i.len)) <= 13'd4096))
  `BSP_ASSERT(
      RlastMatches,
      beat_in |-> (axi_rlast_i == ((in_count_q + 1'b1 == rd_job.in_beats) || (in_count_q + 1'b1 == rd_job.first_beats))))
  `BSP_ASSERT(NoRidOther, axi_rvalid_i |-> (axi_rid_i == '0))
  `BSP_ASSERT(SkidNoOverflow, read_pending_q |-> out_ready)
  `BSP_ASSERT(NoReadInTeardown,
              axi_arvalid_o && !ar_shown_q |-> !func_teardown_i[ar_job_q.job.func])
  `BSP_ASSERT(ArShownHeld, ar_shown_q |-> axi_arvalid_o)
  `BSP_ASSERT(ArValidFormed, axi_arvalid_o == (ar_live && !ar_cut))
  `BSP_ASSERT(ArTeardownExact, ar_busy_q |-> ar_teardown_q == func_teardown_i[ar_job_q.job.func])
  `BSP_ASSERT(RdPushHasRoom, rd_push |-> rd_fifo_ready)
  `BSP_ASSERT(ArDoneHasRoom, ar_done |-> end_ready)
  `BSP_ASSERT(UnresolvedIsInAr, rd_valid && !end_valid |-> ar_busy_q && ar_second_q)
  `BSP_ASSERT(EndFollowsRead, end_valid |-> rd_valid)
  `BSP_ASSERT(RdDoneHasRoom, rd_valid |-> emit_fifo_ready)
  `BSP_ASSERT_KNOWN(HdrValidKnown, wr_hdr_valid_o)
  `BSP_ASSERT_KNOWN(DataValidKnown, wr_data_valid_o)

endmodule
