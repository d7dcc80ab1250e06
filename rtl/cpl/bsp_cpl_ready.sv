// Ready lists per function

`include "bsp_assert.svh"

module bsp_cpl_ready
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input func_mask_t func_teardown_i,

    // Finished data reads
    input logic         push_i,
    input ready_entry_t push_entry_i,

    // Room behind the pop
    input logic live_room_i,
    input logic purge_room_i,
    input logic hold_i,

    // Pop, and the entry one cycle later
    output logic         pop_o,
    output data_index_t  pop_index_o,
    output logic         out_valid_o,
    output ready_entry_t out_entry_o,
    output logic         out_purge_o
);

  typedef struct packed {
    end_kind_e kind;
    logic [LineCntW-1:0] nlines;
  } ready_info_t;

  func_mask_t nonempty_q;
  data_index_t [NumFunc-1:0] head_q, tail_q;
  logic pend_q;
  func_t pend_func_q;
  data_index_t next_data;
  ready_info_t info_write, info_data;

  func_mask_t purge_req, live_req, request;
  logic use_purge, arb_valid;
  func_t arb_index, pointer_q;
  logic grant_valid_q, grant_purge_q;
  func_t grant_func_q;

  logic  pop;
  data_index_t pop_head, pop_tail;
  logic pop_last;
  func_t push_func;
  data_index_t push_index;
  logic push_alone;

  logic out_valid_q, out_purge_q;
  tag_t  out_tag_q;
  func_t out_func_q;

  // Choose a list, functions in teardown first and the others in turn
  assign purge_req = nonempty_q & func_teardown_i;
  assign live_req  = nonempty_q & ~func_teardown_i;
  assign use_purge = (purge_req != '0) && purge_room_i;
  assign request   = use_purge ? purge_req : (live_room_i ? live_req : '0);

  bsp_rr_arb #(
      .NumReq(NumFunc)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i  (request),
      .ptr_i  (pointer_q),
      .valid_o(arb_valid),
      .grant_o(),
      .index_o(arb_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_purge_q <= 1'b0;
      grant_func_q <= '0;
      pointer_q <= '0;
    end else begin
      grant_valid_q <= arb_valid;
      grant_purge_q <= use_purge;
      grant_func_q  <= arb_index;
      if (arb_valid) pointer_q <= arb_index + 1'b1;
    end
  end

  // Pop the head of the granted list. The head of a list popped in the last cycle is still in
  // the next-pointer RAM's output.
  assign pop_head = (pend_q && pend_func_q == grant_func_q) ? next_data : head_q[grant_func_q];
  assign pop_tail = tail_q[grant_func_q];
  assign pop_last = (pop_head == pop_tail);
  assign pop = grant_valid_q && nonempty_q[grant_func_q]
               && (func_teardown_i[grant_func_q] == grant_purge_q)
               && (grant_purge_q ? purge_room_i : live_room_i) && !hold_i;

  // Append at the tail
  assign push_func = push_entry_i.func;
  assign push_index = data_index(push_entry_i.tag);
  assign push_alone = !nonempty_q[push_func] || (pop && grant_func_q == push_func && pop_last);

  bsp_ram_1r1w #(
      .Width(DataIndexW),
      .Depth(NumDataTag)
  ) u_next (
      .clk_i,
      .rd_en_i  (pop),
      .rd_addr_i(pop_head),
      .rd_data_o(next_data),
      .wr_en_i  (push_i && !push_alone),
      .wr_addr_i(tail_q[push_func]),
      .wr_data_i(push_index)
  );

  assign info_write = '{kind: push_entry_i.kind, nlines: push_entry_i.nlines};

  bsp_ram_1r1w #(
      .Width($bits(ready_info_t)),
      .Depth(NumDataTag)
  ) u_info (
      .clk_i,
      .rd_en_i  (pop),
      .rd_addr_i(pop_head),
      .rd_data_o(info_data),
      .wr_en_i  (push_i),
      .wr_addr_i(push_index),
      .wr_data_i(info_write)
  );

  // Update the list ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      pend_q <= 1'b0;
      pend_func_q <= '0;
    end else begin
      if (pend_q) head_q[pend_func_q] <= next_data;
      if (pop && pop_last) nonempty_q[grant_func_q] <= 1'b0;
      if (push_i) begin
        nonempty_q[push_func] <= 1'b1;
        tail_q[push_func] <= push_index;
        if (push_alone) head_q[push_func] <= push_index;
      end
      pend_q <= pop && !pop_last;
      pend_func_q <= grant_func_q;
    end
  end

  // Hand the entry on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_purge_q <= 1'b0;
      out_tag_q   <= '0;
      out_func_q  <= '0;
    end else begin
      out_valid_q <= pop;
      out_purge_q <= grant_purge_q;
      out_tag_q   <= data_tag(pop_head);
      out_func_q  <= grant_func_q;
    end
  end

  assign pop_o = pop;
  assign pop_index_o = pop_head;
  assign out_valid_o = out_valid_q;
  assign out_purge_o = out_purge_q;
  assign out_entry_o = '{
          tag: out_tag_q,
          func: out_func_q,
          kind: info_data.kind,
          nlines: info_data.nlines
      };

`ifndef SYNTHESIS
  // Shadow of list membership
  logic [NumDataTag-1:0] listed_q;
  func_t [NumDataTag-1:0] owner_q;
  logic [NumFunc-1:0][DataIndexW:0] length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      owner_q  <= '0;
      length_q <= '0;
    end else begin
      if (pop) begin
        listed_q[pop_head] <= 1'b0;
        length_q[grant_func_q] <= length_q[grant_func_q] - 1'b1;
      end
      if (push_i) begin
        listed_q[push_index] <= 1'b1;
        owner_q[push_index] <= push_func;
        length_q[push_func] <= length_q[push_func] + 1'b1
            - (DataIndexW + 1)'(pop && grant_func_q == push_func);
      end
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_check
    `BSP_ASSERT(ReadyNonemptyCount, nonempty_q[f] == (length_q[f] != '0))
  end

  `BSP_ASSERT(ReadyPushData, push_i |-> push_entry_i.tag >= tag_t'(FirstDataTag))
  `BSP_ASSERT(ReadyPushOnce, push_i |-> !listed_q[push_index])
  `BSP_ASSERT(ReadyPopListed, pop |-> listed_q[pop_head] && owner_q[pop_head] == grant_func_q)
  `BSP_ASSERT(ReadyPopTeardown, pop |-> func_teardown_i[grant_func_q] == grant_purge_q)
  `BSP_ASSERT(ReadyLastMatchesLength, pop |-> pop_last == (length_q[grant_func_q] == 1))
  `BSP_ASSERT_KNOWN(ReadyPopKnown, pop_o)
`endif

endmodule
