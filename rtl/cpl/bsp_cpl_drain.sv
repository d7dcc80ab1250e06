// Buffer drain to AXI writes

`include "bsp_assert.svh"

module bsp_cpl_drain
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input func_mask_t               func_teardown_i,
    input func_mask_t               func_teardown_start_i,
    input aperture_t  [NumFunc-1:0] aperture_i,

    // Issue record
    input logic      issue_valid_i,
    // The full host address is kept by the fault address RAM
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_issue_t issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Finished data reads
    input logic         ready_push_i,
    input ready_entry_t ready_entry_i,

    // Line buffer
    output logic                    list_read_o,
    output tag_t                    list_tag_o,
    output logic  [ LineIndexW-1:0] list_index_o,
    input  line_t                   list_line_i,
    output logic                    group_read_o,
    output tag_t                    group_tag_o,
    input  line_t [LinesPerTag-1:0] group_line_i,
    output logic                    read_req_o,
    output line_t                   read_line_o,
    input  logic                    read_grant_i,
    input  data_t                   read_data_i,
    output logic                    free_o,
    output line_t                   free_line_o,
    output logic  [LinesPerTag-1:0] group_free_o,
    output line_t [LinesPerTag-1:0] group_free_line_o,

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

  typedef struct packed {
    ready_entry_t entry;
    tag_info_t info;
    logic request_inside;
    logic first_inside;
    dev_addr_t addr;
    logic [BeatCountW-1:0] nbeats;
    logic [6:0] to_page;
    logic [5:0] dev_lo;
    logic [LineCntW-1:0] charged;
    logic [5:0] shift;
    logic lead;
    logic [6:0] last_hi;
    logic [DevAddrW-1:12] next_page;
  } shape_t;

  // Ready lists
  logic ready_pop, ready_valid, ready_purge;
  data_index_t  ready_index;
  ready_entry_t ready_entry;
  logic live_room, purge_room, hold;

  // Shaping pipeline
  tag_info_t info, info_write;
  logic p2_valid_q, p3_valid_q, p4_valid_q;
  logic p2_purge_q, p3_purge_q, p4_purge_q;
  ready_entry_t p2_entry_q, p3_entry_q;
  tag_info_t p2_info_q, p3_info_q;
  aperture_t p2_aperture_q;
  dev_addr_t p3_addr_q;
  logic [DevAddrW+1:0] p3_room_q;
  shape_t p4_q;
  logic [2:0] in_prep;
  logic to_purge;
  job_t job_d;
  aw_entry_t aw_d;
  resp_entry_t resp_d;
  purge_entry_t purge_d;

  // Job, address, response and purge queues
  logic job_push, aw_push, resp_push, purge_push;
  logic [$clog2(JobDepth+1)-1:0] job_count;
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  logic [$clog2(RespDepth+1)-1:0] resp_count;
  logic [$clog2(PurgeDepth+1)-1:0] purge_count;
  logic drop_valid, drop_take;
  purge_entry_t drop;
  logic start, start_dropped;
  logic sent_valid;
  logic [1:0] sent;
  logic purge_fire, move_end_valid, purge_end_valid;
  job_end_t move_end, purge_end;
  logic retire_done_valid;
  req_done_t retire_done;
  func_t retire_done_func;
  seq_t resp_seq, ended_seq, flushed_seq, issued_seq, aw_seq_next;
  logic ended_valid, flushed_valid, issued_valid, aw_early_next;

  // Pop a read only when every queue it may enter has room. A function can enter teardown while
  // its read is being shaped, so a live read also needs room in the purge queue.
  assign in_prep = 3'(ready_valid) + 3'(p2_valid_q) + 3'(p3_valid_q) + 3'(p4_valid_q);
  assign purge_room = (32'(purge_count) + 32'(in_prep) < PurgeDepth);
  assign live_room = purge_room && (32'(job_count) + 32'(in_prep) < JobDepth)
                     && (32'(aw_count) + 32'(in_prep) < AwDepth)
                     && (32'(resp_count) + 32'(in_prep) < RespDepth);

  // Stop popping while a waiting job is dropped, so the shaping leaves the purge queue's input free
  assign hold = drop_valid;

  bsp_cpl_ready u_ready (
      .clk_i,
      .rst_ni,
      .func_teardown_i,
      .push_i      (ready_push_i),
      .push_entry_i(ready_entry_i),
      .live_room_i (live_room),
      .purge_room_i(purge_room),
      .hold_i      (hold),
      .pop_o       (ready_pop),
      .pop_index_o (ready_index),
      .out_valid_o (ready_valid),
      .out_entry_o (ready_entry),
      .out_purge_o (ready_purge)
  );

  // Issue record for the drain
  assign info_write = '{
          qnum: issue_i.qnum,
          slot: issue_i.owner,
          len: issue_i.len,
          host_lo: issue_i.host_lo,
          dev_off: issue_i.dev_off
      };

  bsp_ram_1r1w #(
      .Width($bits(tag_info_t)),
      .Depth(NumDataTag)
  ) u_info (
      .clk_i,
      .rd_en_i  (ready_pop),
      .rd_addr_i(ready_index),
      .rd_data_o(info),
      .wr_en_i  (issue_valid_i && issue_i.tclass == TC_DATA),
      .wr_addr_i(data_index(issue_i.tag)),
      .wr_data_i(info_write)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= ready_valid;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  // Look up the aperture
  always_ff @(posedge clk_i) begin
    if (ready_valid) begin
      p2_entry_q <= ready_entry;
      p2_purge_q <= ready_purge;
      p2_info_q <= info;
      p2_aperture_q <= aperture_i[ready_entry.func];
    end
  end

  // Add the device offset
  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_entry_q <= p2_entry_q;
      p3_purge_q <= p2_purge_q;
      p3_info_q  <= p2_info_q;
      p3_room_q  <= {2'b0, p2_aperture_q.size} - {1'b0, p2_info_q.dev_off};
      p3_addr_q  <= p2_aperture_q.base + p2_info_q.dev_off[DevAddrW-1:0];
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
      p4_purge_q <= p3_purge_q;
      p4_q <= '{
          entry: p3_entry_q,
          info: p3_info_q,
          request_inside:
          !
          p3_room_q[DevAddrW+1]
          && (
          big_room || p3_room_q[12:0] >= 13'(p3_info_q.len)
          ),
          first_inside: !p3_room_q[DevAddrW+1] && (big_room || p3_room_q[12:0] >= first_bytes),
          addr: p3_addr_q,
          nbeats: BeatCountW'(last_off[10:6]) + 1'b1,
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
    logic [BeatCountW-1:0] first_burst;

    discard = (p4_q.entry.kind != END_OK) || !p4_q.first_inside;
    if (p4_q.entry.kind != END_OK) status = end_status(p4_q.entry.kind);
    else if (!p4_q.request_inside) status = ST_APERTURE;
    else status = ST_OK;
    first_burst = (7'(p4_q.nbeats) <= p4_q.to_page) ? p4_q.nbeats : BeatCountW'(p4_q.to_page);

    job_d = '{
        seq: resp_seq,
        tag: p4_q.entry.tag,
        func: p4_q.entry.func,
        slot: p4_q.info.slot,
        kind: p4_q.entry.kind,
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
        seq: resp_seq,
        func: p4_q.entry.func,
        line_addr: p4_q.addr[DevAddrW-1:6],
        next_page: p4_q.next_page,
        first_burst: first_burst,
        second_burst: p4_q.request_inside ? (p4_q.nbeats - first_burst) : '0
    };

    resp_d = '{
        slot: p4_q.info.slot,
        func: p4_q.entry.func,
        qnum: p4_q.info.qnum,
        status: status,
        bursts: discard ? 2'd0 : ((aw_d.second_burst != '0) ? 2'd2 : 2'd1),
        addr: p4_q.info.dev_off[DevAddrW-1:0]
    };

    purge_d = '{
        tag: p4_q.entry.tag,
        func: p4_q.entry.func,
        slot: p4_q.info.slot,
        status: purge_status(p4_q.entry.kind),
        quar: p4_q.entry.kind == END_TIMEOUT,
        nlines: p4_q.entry.nlines,
        charged: p4_q.charged
    };
  end

  // Send the read to the purge when its function is in teardown, else to the AXI side. A waiting
  // job dropped by teardown enters the purge in a cycle the shaping leaves free.
  assign to_purge = p4_valid_q && (p4_purge_q || func_teardown_i[p4_q.entry.func]);
  assign job_push = p4_valid_q && !to_purge;
  assign aw_push = job_push && !job_d.discard;
  assign resp_push = job_push;
  assign drop_take = drop_valid && !to_purge && purge_room;
  assign purge_push = to_purge || drop_take;

  bsp_cpl_move u_move (
      .clk_i,
      .rst_ni,
      .func_teardown_i,
      .func_teardown_start_i,
      .job_push_i     (job_push),
      .job_i          (job_d),
      .job_count_o    (job_count),
      .aw_push_i      (aw_push),
      .aw_i           (aw_d),
      .aw_count_o     (aw_count),
      .drop_valid_o   (drop_valid),
      .drop_o         (drop),
      .drop_take_i    (drop_take),
      .start_o        (start),
      .start_dropped_o(start_dropped),
      .sent_valid_o   (sent_valid),
      .sent_o         (sent),
      .ended_valid_o  (ended_valid),
      .ended_seq_o    (ended_seq),
      .flushed_valid_o(flushed_valid),
      .flushed_seq_o  (flushed_seq),
      .issued_valid_o (issued_valid),
      .issued_seq_o   (issued_seq),
      .aw_seq_next_o  (aw_seq_next),
      .aw_early_next_i(aw_early_next),
      .list_block_i   (purge_fire),
      .list_read_o,
      .list_tag_o,
      .list_index_o,
      .list_line_i,
      .read_req_o,
      .read_line_o,
      .read_grant_i,
      .read_data_i,
      .free_o,
      .free_line_o,
      .end_block_i    (purge_fire),
      .end_valid_o    (move_end_valid),
      .end_o          (move_end),
      .axi_awvalid_o,
      .axi_awready_i,
      .axi_awid_o,
      .axi_awaddr_o,
      .axi_awlen_o,
      .axi_awsize_o,
      .axi_awburst_o,
      .axi_wvalid_o,
      .axi_wready_i,
      .axi_wdata_o,
      .axi_wstrb_o,
      .axi_wlast_o
  );

  bsp_cpl_retire u_retire (
      .clk_i,
      .rst_ni,
      .func_teardown_i,
      .resp_push_i    (resp_push),
      .resp_i         (resp_d),
      .resp_seq_o     (resp_seq),
      .resp_count_o   (resp_count),
      .ended_valid_i  (ended_valid),
      .ended_seq_i    (ended_seq),
      .flushed_valid_i(flushed_valid),
      .flushed_seq_i  (flushed_seq),
      .issued_valid_i (issued_valid),
      .issued_seq_i   (issued_seq),
      .aw_seq_next_i  (aw_seq_next),
      .aw_early_next_o(aw_early_next),
      .start_i        (start),
      .start_dropped_i(start_dropped),
      .sent_valid_i   (sent_valid),
      .sent_i         (sent),
      .axi_bvalid_i,
      .axi_bready_o,
      .axi_bid_i,
      .axi_bresp_i,
      .done_valid_o   (retire_done_valid),
      .done_o         (retire_done),
      .done_func_o    (retire_done_func),
      .fault_valid_o,
      .fault_o
  );

  bsp_cpl_purge u_purge (
      .clk_i,
      .rst_ni,
      .push_i            (purge_push),
      .entry_i           (to_purge ? purge_d : drop),
      .count_o           (purge_count),
      .group_read_o      (purge_fire),
      .group_tag_o,
      .group_line_i,
      .group_free_o,
      .group_free_line_o,
      .end_valid_o       (purge_end_valid),
      .end_o             (purge_end),
      .drain_done_valid_i(retire_done_valid),
      .drain_done_i      (retire_done),
      .drain_done_func_i (retire_done_func),
      .done_valid_o,
      .done_o,
      .done_func_o
  );

  assign group_read_o = purge_fire;

  // Return tags from either side. The purge never ends a tag in the cycle the drain does.
  assign end_valid_o = move_end_valid || purge_end_valid;
  assign end_o = purge_end_valid ? purge_end : move_end;

`ifndef SYNTHESIS
  `BSP_ASSERT(EndOneSide, !(move_end_valid && purge_end_valid))
  `BSP_ASSERT(
      RequestLen,
      p4_valid_q |-> p4_q.info.len != '0 && 32'(p4_q.info.host_lo[8:0]) + 32'(p4_q.info.len) <= 512)
  `BSP_ASSERT(JobLines, job_push && !job_d.discard |-> p4_q.entry.nlines == p4_q.charged)
`endif

endmodule
