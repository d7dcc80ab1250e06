// Tag timeout sweep

`include "bsp_assert.svh"

module bsp_cpl_sweep
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [TimeoutW-1:0] timeout_i,

    // Issue stamps the tag
    input logic issue_valid_i,
    input tag_t issue_tag_i,

    // Tag table
    input  logic       [NumTag-1:0] busy_i,
    output tag_t                    state_tag_o,
    input  tag_state_t              state_i,

    // Intake and drain activity
    input logic [NumHazard-1:0] hazard_valid_i,
    input tag_t [NumHazard-1:0] hazard_tag_i,
    input logic                 rx_busy_i,
    input logic                 drain_busy_i,

    output logic         event_valid_o,
    output sweep_event_t event_o
);

  localparam int unsigned PrescaleW = $clog2(TimeoutTickCycles);

  logic [PrescaleW-1:0] prescale_q;
  logic [TickW-1:0] now_q;
  logic [TickW-1:0] limit_q;

  tag_t read_tag_q;
  logic check_valid_q, check_expired_q;
  tag_t check_tag_q;
  logic compare_valid_q;
  tag_t compare_tag_q;
  logic [TickW-1:0] stamp;

  logic hold, hazard, timeout, release_tag, act;
  logic stamp_write;
  tag_t stamp_tag;
  logic issue_q;
  tag_t issue_tag_q;
  logic [TickW-1:0] issue_now_q;

  // Count ticks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      now_q <= '0;
      limit_q <= TickW'(1);
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (prescale_q == PrescaleW'(TimeoutTickCycles - 1)) now_q <= now_q + 1'b1;
      limit_q <= (timeout_i == '0) ? TickW'(1) : TickW'(timeout_i);
    end
  end

  // Stamp a new tag one cycle after its issue, keeping the issue port out of the sweep's timing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_tag_q <= '0;
      issue_now_q <= '0;
    end else begin
      issue_q <= issue_valid_i;
      issue_tag_q <= issue_tag_i;
      issue_now_q <= now_q;
    end
  end

  assign stamp_write = issue_q || (act && timeout);
  assign stamp_tag   = issue_q ? issue_tag_q : check_tag_q;

  bsp_ram_1r1w #(
      .Width(TickW),
      .Depth(NumTag)
  ) u_stamp (
      .clk_i,
      .rd_en_i  (!hold && busy_i[read_tag_q]),
      .rd_addr_i(read_tag_q),
      .rd_data_o(stamp),
      .wr_en_i  (stamp_write),
      .wr_addr_i(stamp_tag),
      .wr_data_i(issue_q ? issue_now_q : now_q)
  );

  // Visit one tag a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
      compare_valid_q <= 1'b0;
      compare_tag_q <= '0;
      check_valid_q <= 1'b0;
      check_expired_q <= 1'b0;
      check_tag_q <= '0;
    end else if (!hold) begin
      read_tag_q <= (read_tag_q == TagW'(NumTag - 1)) ? '0 : read_tag_q + 1'b1;
      compare_valid_q <= busy_i[read_tag_q] && !(issue_valid_i && issue_tag_i == read_tag_q)
                         && !(issue_q && issue_tag_q == read_tag_q);
      compare_tag_q <= read_tag_q;
      check_valid_q <= compare_valid_q && !(issue_valid_i && issue_tag_i == compare_tag_q);
      check_expired_q <= ((now_q - stamp) > limit_q);
      check_tag_q <= compare_tag_q;
    end else if (issue_valid_i) begin
      if (issue_tag_i == compare_tag_q) compare_valid_q <= 1'b0;
      if (issue_tag_i == check_tag_q) check_valid_q <= 1'b0;
    end
  end

  // Decide on the tag under check
  assign state_tag_o = check_tag_q;

  always_comb begin
    hazard = 1'b0;
    for (int h = 0; h < NumHazard; h++) begin
      if (hazard_valid_i[h] && hazard_tag_i[h] == check_tag_q) hazard = 1'b1;
    end
  end

  assign timeout = check_valid_q && check_expired_q && state_i.flags.pending;
  assign release_tag = check_valid_q && check_expired_q && state_i.flags.quar
                       && !state_i.flags.ready;
  assign hold = (timeout && issue_q)
                || ((timeout || release_tag) && (hazard || rx_busy_i || drain_busy_i));
  assign act = (timeout || release_tag) && !hold;

  assign event_valid_o = act;
  assign event_o = '{
          timeout: timeout,
          release_tag: release_tag,
          tag: check_tag_q,
          fixed: state_i.fixed,
          nlines: state_i.count.nlines
      };

`ifndef SYNTHESIS
  `BSP_ASSERT(SweepOneAction, !(timeout && release_tag))
  `BSP_ASSERT(SweepBusyTag, event_valid_o |-> state_i.flags.busy)
  `BSP_ASSERT_KNOWN(SweepValidKnown, event_valid_o)
`endif

endmodule
