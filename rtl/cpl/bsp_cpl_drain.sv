// Buffer drain to AXI writes

`include "bsp_assert.svh"

module bsp_cpl_drain
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input func_mask_t               func_teardown_i,
    input aperture_t  [NumFunc-1:0] aperture_i,

    // Issue record
    input logic      issue_valid_i,
    // The full host address is kept by the fault address RAM
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_issue_t issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ready queue
    input logic         ready_push_i,
    input ready_entry_t ready_entry_i,

    // Line buffer
    output logic                   list_read_o,
    output tag_t                   list_tag_o,
    output logic  [LineIndexW-1:0] list_index_o,
    input  line_t                  list_line_i,
    output logic                   read_req_o,
    output line_t                  read_line_o,
    input  logic                   read_grant_i,
    input  data_t                  read_data_i,
    output logic                   free_o,
    output line_t                  free_line_o,

    // Tag return
    output logic     end_valid_o,
    output job_end_t end_o,

    // AXI write channels
    output logic                   axi_awvalid_o,
    input  logic                   axi_awready_i,
    output logic      [AxiIdW-1:0] axi_awid_o,
    output dev_addr_t              axi_awaddr_o,
    output logic      [       7:0] axi_awlen_o,
    output logic      [       2:0] axi_awsize_o,
    output logic      [       1:0] axi_awburst_o,
    output logic                   axi_wvalid_o,
    input  logic                   axi_wready_i,
    output data_t                  axi_wdata_o,
    output strb_t                  axi_wstrb_o,
    output logic                   axi_wlast_o,
    input  logic                   axi_bvalid_i,
    output logic                   axi_bready_o,
    input  logic      [AxiIdW-1:0] axi_bid_i,
    input  logic      [       1:0] axi_bresp_i,

    // Request done
    output logic      done_valid_o,
    output req_done_t done_o,
    output func_t     done_func_o,
    output logic      fault_valid_o,
    output fault_t    fault_o
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned RespDepth = 32;
  localparam int unsigned WDepth = 4;
  localparam int unsigned BeatW = 4;
  localparam logic [AxiIdW-1:0] WriteId = '0;

  typedef struct packed {
    tag_t tag;
    func_t func;
    logic quar;
    logic discard;
    logic [LineCntW-1:0] nlines;
    logic [LineCntW-1:0] charged;
    logic [ItemW-1:0] items;
    logic [5:0] shift;
    logic lead;
    logic [BeatW-1:0] nbeats;
    logic [BeatW-1:0] out_beats;
    logic [BeatW-1:0] first_burst;
    logic [5:0] dev_lo;
    logic [6:0] last_hi;
  } job_t;

  typedef struct packed {
    logic [DevAddrW-1:6] line_addr;
    logic [DevAddrW-1:12] next_page;
    logic [BeatW-1:0] first_burst;
    logic [BeatW-1:0] second_burst;
  } aw_entry_t;

  typedef struct packed {
    slot_t slot;
    func_t func;
    queue_t qnum;
    status_e status;
    logic [1:0] bursts;
    dev_addr_t addr;
  } resp_entry_t;

  typedef struct packed {
    tag_t tag;
    func_t func;
    logic quar;
    logic [LineCntW-1:0] charged;
    logic has_line;
    logic read;
    logic out;
    logic [5:0] shift;
    logic [6:0] lo;
    logic [6:0] hi;
    logic wlast;
    logic job_last;
  } item_t;

  typedef struct packed {
    logic read;
    logic out;
    logic [5:0] shift;
    logic [6:0] lo;
    logic [6:0] hi;
    logic wlast;
  } beat_item_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } w_beat_t;

  // Ready queue
  logic ready_valid, ready_ready, ready_pop;
  ready_entry_t ready_head;
  logic [$clog2(NumDataTag+1)-1:0] ready_count;

  bsp_fifo #(
      .Width($bits(ready_entry_t)),
      .Depth(NumDataTag)
  ) u_ready (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (ready_push_i),
      .in_ready_o (ready_ready),
      .in_data_i  (ready_entry_i),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      .out_data_o (ready_head),
      .count_o    (ready_count)
  );

  // Issue record for the drain
  tag_info_t info, info_write;

  assign info_write = '{
          func: issue_i.func,
          qnum: issue_i.qnum,
          slot: issue_i.owner,
          len: issue_i.len,
          host_lo: issue_i.host_lo,
          dev_off: issue_i.dev_off
      };

  bsp_ram_1r1w #(
      .Width($bits(tag_info_t)),
      .Depth(NumTag)
  ) u_info (
      .clk_i,
      .rd_en_i  (ready_pop),
      .rd_addr_i(ready_head.tag),
      .rd_data_o(info),
      .wr_en_i  (issue_valid_i && issue_i.tclass == TC_DATA),
      .wr_addr_i(issue_i.tag),
      .wr_data_i(info_write)
  );

  // Job, address and response queues
  logic job_in, job_ready, job_valid, job_pop;
  job_t job_d, job;
  logic [$clog2(JobDepth+1)-1:0] job_count;
  logic aw_in, aw_ready, aw_valid, aw_pop;
  aw_entry_t aw_d, aw_head;
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  logic resp_in, resp_ready, resp_valid, resp_pop;
  resp_entry_t resp_d, resp_head;
  logic [$clog2(RespDepth+1)-1:0] resp_count;
  logic w_in, w_ready, w_valid;
  w_beat_t w_d, w_head;
  logic [$clog2(WDepth+1)-1:0] w_count;

  // Prep pipeline
  typedef struct packed {
    ready_entry_t entry;
    tag_info_t info;
    logic request_inside;
    logic first_inside;
    dev_addr_t addr;
    logic [BeatW-1:0] nbeats;
    logic [6:0] to_page;
    logic [5:0] dev_lo;
    logic [LineCntW-1:0] charged;
    logic [5:0] shift;
    logic lead;
    logic [6:0] last_hi;
    logic [DevAddrW-1:12] next_page;
  } shape_t;

  logic p1_valid_q, p2_valid_q, p3_valid_q, p4_valid_q;
  ready_entry_t p1_entry_q, p2_entry_q, p3_entry_q;
  tag_info_t p2_info_q, p3_info_q;
  aperture_t p2_aperture_q;
  dev_addr_t p3_addr_q;
  logic [DevAddrW:0] p3_room_q;
  shape_t p4_q;
  logic [2:0] in_prep;

  // Pop a tag only when every queue behind the prep has room
  assign in_prep = 3'(p1_valid_q) + 3'(p2_valid_q) + 3'(p3_valid_q) + 3'(p4_valid_q);
  assign ready_pop = ready_valid
                     && (32'(job_count) + 32'(in_prep) < JobDepth)
                     && (32'(aw_count) + 32'(in_prep) < AwDepth)
                     && (32'(resp_count) + 32'(in_prep) < RespDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= ready_pop;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  // Look up the aperture
  always_ff @(posedge clk_i) begin
    if (ready_pop) p1_entry_q <= ready_head;
    if (p1_valid_q) begin
      p2_entry_q <= p1_entry_q;
      p2_info_q <= info;
      p2_aperture_q <= aperture_i[info.func];
    end
  end

  // Add the device offset
  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_entry_q <= p2_entry_q;
      p3_info_q  <= p2_info_q;
      p3_room_q  <= {1'b0, p2_aperture_q.size} - {1'b0, p2_info_q.dev_off};
      p3_addr_q  <= p2_aperture_q.base + p2_info_q.dev_off;
    end
  end

  // Check bursts against the aperture
  always_ff @(posedge clk_i) begin
    logic [10:0] last_off;
    logic [5:0] host_lo, dev_lo;
    logic [12:0] to_page_bytes, first_bytes;
    logic big_room;
    if (p3_valid_q) begin
      host_lo = p3_info_q.host_lo[5:0];
      dev_lo = p3_addr_q[5:0];
      last_off = 11'(dev_lo) + 11'(p3_info_q.len) - 11'd1;
      to_page_bytes = 13'h1000 - 13'(p3_addr_q[11:0]);
      first_bytes = (13'(p3_info_q.len) < to_page_bytes) ? 13'(p3_info_q.len) : to_page_bytes;
      big_room = (p3_room_q[DevAddrW-1:13] != '0);
      p4_q <= '{
          entry: p3_entry_q,
          info: p3_info_q,
          request_inside:
          !
          p3_room_q[DevAddrW]
          && (
          big_room || p3_room_q[12:0] >= 13'(p3_info_q.len)
          ),
          first_inside: !p3_room_q[DevAddrW] && (big_room || p3_room_q[12:0] >= first_bytes),
          addr: p3_addr_q,
          nbeats: BeatW'(last_off[10:6]) + 1'b1,
          to_page: 7'd64 - 7'(p3_addr_q[11:6]),
          dev_lo: dev_lo,
          charged: LineCntW'((11'(host_lo) + 11'(p3_info_q.len) + 11'd63) >> 6),
          shift: host_lo - dev_lo,
          lead: host_lo > dev_lo,
          last_hi: 7'(last_off[5:0]) + 7'd1,
          next_page: p3_addr_q[DevAddrW-1:12] + 1'b1
      };
    end
  end

  // Split bursts and set the outcome. A second burst outside the aperture is dropped while the
  // first is still written.
  always_comb begin
    logic discard;
    status_e status;
    logic [BeatW-1:0] first_burst;

    discard = (p4_q.entry.kind != END_OK) || !p4_q.first_inside;
    if (p4_q.entry.kind != END_OK) status = end_status(p4_q.entry.kind);
    else if (!p4_q.request_inside) status = ST_APERTURE;
    else status = ST_OK;
    first_burst = (7'(p4_q.nbeats) <= p4_q.to_page) ? p4_q.nbeats : BeatW'(p4_q.to_page);

    job_d = '{
        tag: p4_q.entry.tag,
        func: p4_q.info.func,
        quar: p4_q.entry.kind == END_TIMEOUT,
        discard: discard,
        nlines: p4_q.entry.nlines,
        charged: p4_q.charged,
        items: '0,
        shift: p4_q.shift,
        lead: p4_q.lead,
        nbeats: p4_q.nbeats,
        out_beats: p4_q.request_inside ? p4_q.nbeats : first_burst,
        first_burst: first_burst,
        dev_lo: p4_q.dev_lo,
        last_hi: p4_q.last_hi
    };
    if (discard) begin
      job_d.items = (p4_q.entry.nlines == '0) ? ItemW'(1) : ItemW'(p4_q.entry.nlines);
    end else begin
      job_d.items = ItemW'(p4_q.nbeats) + ItemW'(p4_q.lead);
    end

    aw_d = '{
        line_addr: p4_q.addr[DevAddrW-1:6],
        next_page: p4_q.next_page,
        first_burst: first_burst,
        second_burst: p4_q.request_inside ? (p4_q.nbeats - first_burst) : '0
    };

    resp_d = '{
        slot: p4_q.info.slot,
        func: p4_q.info.func,
        qnum: p4_q.info.qnum,
        status: status,
        bursts: discard ? 2'd0 : ((aw_d.second_burst != '0) ? 2'd2 : 2'd1),
        addr: p4_q.info.dev_off
    };
  end

  assign job_in  = p4_valid_q;
  assign aw_in   = p4_valid_q && !job_d.discard;
  assign resp_in = p4_valid_q;

  bsp_fifo #(
      .Width($bits(job_t)),
      .Depth(JobDepth)
  ) u_job (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (job_in),
      .in_ready_o (job_ready),
      .in_data_i  (job_d),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (job_count)
  );

  bsp_fifo #(
      .Width($bits(aw_entry_t)),
      .Depth(AwDepth)
  ) u_aw (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (aw_in),
      .in_ready_o (aw_ready),
      .in_data_i  (aw_d),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  bsp_fifo #(
      .Width($bits(resp_entry_t)),
      .Depth(RespDepth)
  ) u_resp (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (resp_in),
      .in_ready_o (resp_ready),
      .in_data_i  (resp_d),
      .out_valid_o(resp_valid),
      .out_ready_i(resp_pop),
      .out_data_o (resp_head),
      .count_o    (resp_count)
  );

  // Record job-start decisions in job order
  logic job_start, cancel, cancel_q;
  logic aw_cancel_valid, aw_cancel, aw_cancel_ready;
  logic resp_cancel_valid, resp_cancel, resp_cancel_ready;

  bsp_fifo #(
      .Width(1),
      .Depth(AwDepth)
  ) u_aw_cancel (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (job_start && !job.discard),
      .in_ready_o (aw_cancel_ready),
      .in_data_i  (cancel),
      .out_valid_o(aw_cancel_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_cancel),
      .count_o    ()
  );

  bsp_fifo #(
      .Width(1),
      .Depth(RespDepth)
  ) u_resp_cancel (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (job_start),
      .in_ready_o (resp_cancel_ready),
      .in_data_i  (cancel),
      .out_valid_o(resp_cancel_valid),
      .out_ready_i(resp_pop),
      .out_data_o (resp_cancel),
      .count_o    ()
  );

  // Walk the job's items
  logic [ItemW-1:0] item_q;
  logic r_fire;
  item_t r_item;
  logic b_valid_q, b_go, credit_ok;
  item_t b_q;
  logic d_valid_q;
  beat_item_t d_q;
  logic e_valid_q;
  beat_item_t e_q;
  data_t e_data_q, prev_q;
  logic end_valid_q;
  job_end_t end_q;

  // Drop a job whose function is in teardown when it starts, before its address is sent
  assign job_start = r_fire && (item_q == '0);
  assign cancel = (item_q == '0) ? (!job.discard && func_teardown_i[job.func]) : cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cancel_q <= 1'b0;
    else if (job_start) cancel_q <= cancel;
  end

  always_comb begin
    logic [BeatW-1:0] beat;
    logic first_beat, last_beat;
    beat = BeatW'(item_q) - BeatW'(job.lead);
    first_beat = (beat == '0);
    last_beat = (beat == job.nbeats - 1'b1);
    r_item = '{
        tag: job.tag,
        func: job.func,
        quar: job.quar,
        charged: job.charged,
        has_line: (item_q < ItemW'(job.nlines)),
        read: (item_q < ItemW'(job.nlines)) && !job.discard && !cancel,
        out: !job.discard && !cancel && (item_q >= ItemW'(job.lead)) && (beat < job.out_beats),
        shift: job.shift,
        lo: first_beat ? 7'(job.dev_lo) : 7'd0,
        hi: last_beat ? job.last_hi : 7'd64,
        wlast: last_beat || (beat == job.first_burst - 1'b1),
        job_last: (item_q == job.items - 1'b1)
    };
  end

  assign r_fire = job_valid && (!b_valid_q || b_go);
  assign job_pop = r_fire && r_item.job_last;
  assign list_read_o = r_fire && r_item.has_line;
  assign list_tag_o = job.tag;
  assign list_index_o = LineIndexW'(item_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) item_q <= '0;
    else if (r_fire) item_q <= r_item.job_last ? '0 : item_q + 1'b1;
  end

  // Read the line when the W queue has room
  assign credit_ok = (32'(w_count) + 32'(d_valid_q) + 32'(e_valid_q) < WDepth);
  assign read_req_o = b_valid_q && b_q.read && credit_ok;
  assign read_line_o = list_line_i;
  assign b_go = b_valid_q && credit_ok && (!b_q.read || read_grant_i);
  assign free_o = b_go && b_q.has_line;
  assign free_line_o = list_line_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      d_valid_q   <= 1'b0;
      e_valid_q   <= 1'b0;
      end_valid_q <= 1'b0;
    end else begin
      if (r_fire) b_valid_q <= 1'b1;
      else if (b_go) b_valid_q <= 1'b0;
      d_valid_q   <= b_go;
      e_valid_q   <= d_valid_q;
      end_valid_q <= b_go && b_q.job_last;
    end
  end

  // Report the lines charged at issue rather than those written, because the scheduler counted
  // every line the request touches.
  always_ff @(posedge clk_i) begin
    if (r_fire) b_q <= r_item;
    if (b_go) begin
      d_q <= '{
          read: b_q.read,
          out: b_q.out,
          shift: b_q.shift,
          lo: b_q.lo,
          hi: b_q.hi,
          wlast: b_q.wlast
      };
    end
    if (d_valid_q) e_q <= d_q;
    if (d_valid_q && d_q.read) e_data_q <= read_data_i;
    if (e_valid_q) prev_q <= e_data_q;
    if (b_go && b_q.job_last) begin
      end_q <= '{tag: b_q.tag, func: b_q.func, quar: b_q.quar, lines: b_q.charged};
    end
  end

  assign end_valid_o = end_valid_q;
  assign end_o = end_q;

  // Rotate to device alignment
  always_comb begin
    w_d.data = (e_q.shift == '0) ? e_data_q : DataW'({e_data_q, prev_q} >> (8 * e_q.shift));
    w_d.strb = ({DataBytes{1'b1}} << e_q.lo) & ({DataBytes{1'b1}} >> (7'd64 - e_q.hi));
    w_d.last = e_q.wlast;
  end

  assign w_in = e_valid_q && e_q.out;

  bsp_fifo #(
      .Width($bits(w_beat_t)),
      .Depth(WDepth)
  ) u_w (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (w_in),
      .in_ready_o (w_ready),
      .in_data_i  (w_d),
      .out_valid_o(w_valid),
      .out_ready_i(axi_wready_i),
      .out_data_o (w_head),
      .count_o    (w_count)
  );

  assign axi_wvalid_o = w_valid;
  assign axi_wdata_o  = w_head.data;
  assign axi_wstrb_o  = w_head.strb;
  assign axi_wlast_o  = w_head.last;

  // Send one or two bursts
  logic aw_second_q;

  assign axi_awvalid_o = aw_valid && aw_cancel_valid && !aw_cancel;
  assign axi_awid_o = WriteId;
  assign axi_awaddr_o = aw_second_q ? {aw_head.next_page, 12'b0} : {aw_head.line_addr, 6'b0};
  assign axi_awlen_o = 8'(aw_second_q ? aw_head.second_burst : aw_head.first_burst) - 8'd1;
  assign axi_awsize_o = 3'd6;
  assign axi_awburst_o = 2'b01;
  assign aw_pop = (aw_valid && aw_cancel_valid && aw_cancel)
                  || (axi_awvalid_o && axi_awready_i
                      && (aw_second_q || aw_head.second_burst == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_second_q <= 1'b0;
    else if (axi_awvalid_o && axi_awready_i) aw_second_q <= !aw_pop;
  end

  logic unused_inputs;
  assign unused_inputs = ^{issue_i.epoch, axi_bresp_i[0], e_q.read};

  // Retire requests on their last response
  logic [1:0] b_count_q;
  logic b_err_q;
  logic b_take, b_error;
  logic [1:0] bursts;
  logic done_valid_q, fault_valid_q;
  req_done_t done_q;
  func_t done_func_q;
  fault_t fault_q;
  status_e done_status;

  assign bursts = resp_cancel ? 2'd0 : resp_head.bursts;
  assign axi_bready_o = resp_valid && resp_cancel_valid && (bursts != '0);
  assign b_take = axi_bvalid_i && axi_bready_o;
  assign b_error = b_err_q || (b_take && axi_bresp_i[1]);
  assign resp_pop = resp_valid && resp_cancel_valid
                    && ((bursts == '0) || (b_take && (b_count_q + 1'b1 == bursts)));

  always_comb begin
    if (resp_cancel) done_status = ST_GATE_DROP;
    else if (bursts != '0 && b_error) done_status = ST_AXI_ERR;
    else done_status = resp_head.status;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_count_q <= '0;
      b_err_q <= 1'b0;
      done_valid_q <= 1'b0;
      fault_valid_q <= 1'b0;
    end else begin
      if (resp_pop) begin
        b_count_q <= '0;
        b_err_q   <= 1'b0;
      end else if (b_take) begin
        b_count_q <= b_count_q + 1'b1;
        b_err_q   <= b_error;
      end
      done_valid_q  <= resp_pop;
      fault_valid_q <= resp_pop && (done_status == ST_AXI_ERR || done_status == ST_APERTURE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_pop) begin
      done_q <= '{slot: resp_head.slot, status: done_status};
      done_func_q <= resp_head.func;
      fault_q <= '{
          func: resp_head.func,
          qnum: resp_head.qnum,
          kind: (done_status == ST_AXI_ERR) ? FK_AXI_WR : FK_APERTURE,
          addr: 64'(resp_head.addr)
      };
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign done_func_o = done_func_q;
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;

`ifndef SYNTHESIS
  logic unused_signals;
  assign unused_signals = ^{axi_bid_i, ready_count};

  // Track burst lengths
  logic [7:0] aw_lens_q[$];
  logic [8:0] w_beats_q;
  logic w_len_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lens_q.delete();
      w_beats_q <= '0;
    end else begin
      if (axi_awvalid_o && axi_awready_i) aw_lens_q.push_back(axi_awlen_o);
      if (axi_wvalid_o && axi_wready_i) begin
        if (axi_wlast_o) begin
          w_beats_q <= '0;
          if (aw_lens_q.size() != 0) void'(aw_lens_q.pop_front());
        end else begin
          w_beats_q <= w_beats_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    w_len_ok = 1'b1;
    if (aw_lens_q.size() != 0) begin
      w_len_ok = axi_wlast_o == (w_beats_q == 9'(aw_lens_q[0]));
    end
  end

  `BSP_ASSERT_STABLE(AwStable, axi_awvalid_o, axi_awready_i, {axi_awaddr_o, axi_awlen_o, axi_awid_o
                     })
  `BSP_ASSERT_STABLE(WStable, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wstrb_o, axi_wlast_o})
  `BSP_ASSERT(WCountMatchesLen, axi_wvalid_o |-> w_len_ok)
  `BSP_ASSERT(AwInsidePage, axi_awvalid_o |-> 32'(axi_awaddr_o[11:6]) + 32'(axi_awlen_o) < 64)
  `BSP_ASSERT(ReadyNoOverflow, ready_push_i |-> ready_ready)
  `BSP_ASSERT(JobNoOverflow, job_in |-> job_ready)
  `BSP_ASSERT(AwNoOverflow, aw_in |-> aw_ready)
  `BSP_ASSERT(RespNoOverflow, resp_in |-> resp_ready)
  `BSP_ASSERT(WNoOverflow, w_in |-> w_ready)
  `BSP_ASSERT(AwCancelNoOverflow, job_start && !job.discard |-> aw_cancel_ready)
  `BSP_ASSERT(RespCancelNoOverflow, job_start |-> resp_cancel_ready)
  `BSP_ASSERT(BOnlyExpected, axi_bvalid_i |-> resp_valid)
  `BSP_ASSERT(
      RequestLen,
      p4_valid_q |-> p4_q.info.len != '0 && 32'(p4_q.info.host_lo[8:0]) + 32'(p4_q.info.len) <= 512)
  `BSP_ASSERT(JobLines, p4_valid_q && !job_d.discard |-> p4_q.entry.nlines == p4_q.charged)
  `BSP_ASSERT_KNOWN(AwValidKnown, axi_awvalid_o)
  `BSP_ASSERT_KNOWN(WValidKnown, axi_wvalid_o)
  `BSP_ASSERT_KNOWN(BReadyKnown, axi_bready_o)
  `BSP_ASSERT_KNOWN(DoneValidKnown, done_valid_o)
`endif

endmodule
