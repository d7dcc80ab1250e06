// Teardown purge of finished data reads

`include "bsp_assert.svh"

module bsp_cpl_purge
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reads to end without a write
    input  logic                                    push_i,
    input  purge_entry_t                            entry_i,
    output logic         [$clog2(PurgeDepth+1)-1:0] count_o,

    // Line lists and returns
    output logic                    group_read_o,
    output tag_t                    group_tag_o,
    input  line_t [LinesPerTag-1:0] group_line_i,
    output logic  [LinesPerTag-1:0] group_free_o,
    output line_t [LinesPerTag-1:0] group_free_line_o,

    // Tag return
    output logic     end_valid_o,
    output job_end_t end_o,

    // Request done, merged with the drain's
    input  logic      drain_done_valid_i,
    input  req_done_t drain_done_i,
    input  func_t     drain_done_func_i,
    output logic      done_valid_o,
    output req_done_t done_o,
    output func_t     done_func_o
);

  localparam int unsigned DoneDepth = 4;

  typedef struct packed {
    req_done_t done;
    func_t func;
  } done_entry_t;

  logic fifo_ready, fifo_valid, fire;
  purge_entry_t head;
  logic valid_q;
  purge_entry_t entry_q;
  logic done_ready, done_valid, done_pop;
  done_entry_t done_in, done_head;
  logic [$clog2(DoneDepth+1)-1:0] done_count;

  bsp_fifo #(
      .Width($bits(purge_entry_t)),
      .Depth(PurgeDepth)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (entry_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fire),
      .out_data_o (head),
      .count_o    (count_o)
  );

  // Take one read a cycle while its done has room. The drain holds back its own tag return in
  // that cycle, so the two never meet.
  assign fire = fifo_valid && (32'(done_count) + 32'(valid_q) < DoneDepth);
  assign group_read_o = fire;
  assign group_tag_o = head.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= fire;
  end

  always_ff @(posedge clk_i) begin
    if (fire) entry_q <= head;
  end

  // Return every line of the tag at once
  for (genvar i = 0; i < LinesPerTag; i++) begin : g_line
    assign group_free_o[i] = valid_q && (LineCntW'(i) < entry_q.nlines);
  end

  assign group_free_line_o = group_line_i;
  assign end_valid_o = valid_q;
  assign end_o = '{
          tag: entry_q.tag,
          func: entry_q.func,
          quar: entry_q.quar,
          lines: entry_q.charged
      };

  // Report dones in cycles the drain leaves free
  assign done_in = '{done: '{slot: entry_q.slot, status: entry_q.status}, func: entry_q.func};

  bsp_fifo #(
      .Width($bits(done_entry_t)),
      .Depth(DoneDepth)
  ) u_done (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (valid_q),
      .in_ready_o (done_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid),
      .out_ready_i(done_pop),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  assign done_pop = done_valid && !drain_done_valid_i;
  assign done_valid_o = drain_done_valid_i || done_valid;
  assign done_o = drain_done_valid_i ? drain_done_i : done_head.done;
  assign done_func_o = drain_done_valid_i ? drain_done_func_i : done_head.func;

`ifndef SYNTHESIS
  `BSP_ASSERT(PurgeNoOverflow, push_i |-> fifo_ready)
  `BSP_ASSERT(PurgeDoneNoOverflow, valid_q |-> done_ready)
  `BSP_ASSERT(PurgeLines, valid_q |-> entry_q.nlines <= LineCntW'(LinesPerTag))
  `BSP_ASSERT(PurgeLinesCharged, valid_q |-> entry_q.nlines <= entry_q.charged)
  `BSP_ASSERT_KNOWN(PurgeFireKnown, group_read_o)
`endif

endmodule
