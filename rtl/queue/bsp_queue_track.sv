// Descriptor completion tracking

`include "bsp_assert.svh"

module bsp_queue_track
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot life
    input logic        slot_write_valid_i,
    // Each user keeps only its own fields of a slot write
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_write_t slot_write_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        skip_valid_i,
    input slot_t       skip_slot_i,
    input logic        free_valid_i,
    input slot_t       free_slot_i,

    // Request progress
    input logic      issued_valid_i,
    input issued_t   issued_i,
    input logic      h2d_done_valid_i,
    input req_done_t h2d_done_i,
    input logic      d2h_done_valid_i,
    input req_done_t d2h_done_i,

    // Per-slot result
    output logic [NumSlot-1:0]    done_o,
    output status_e [NumSlot-1:0] status_o
);

  localparam int unsigned CountW = 16;
  localparam int unsigned CodeW = 4;
  localparam int unsigned LowW = SlotW / 2;
  localparam int unsigned HighW = SlotW - LowW;

  typedef logic [CountW-1:0] count_t;
  typedef logic [CodeW-1:0] code_t;

  // Decode a slot number in two halves, so every slot takes one AND of two predecoded lines
  function automatic logic [NumSlot-1:0] decode(slot_t slot);
    logic [2**LowW-1:0] low;
    logic [2**HighW-1:0] high;
    for (int i = 0; i < 2 ** LowW; i++) low[i] = (slot[LowW-1:0] == LowW'(i));
    for (int j = 0; j < 2 ** HighW; j++) high[j] = (slot[SlotW-1:LowW] == HighW'(j));
    for (int s = 0; s < NumSlot; s++) decode[s] = high[s/(2**LowW)] && low[s%(2**LowW)];
  endfunction

  // Per-slot flops, with the status kept as a 4-bit code
  logic [NumSlot-1:0] done_q, valid_count_q, arrived_q, dir_q;
  code_t [NumSlot-1:0] code_q;

  // Slot decoders
  logic [1:0][NumSlot-1:0] event_hit, stage_hit;
  logic [NumSlot-1:0] issue_hit, issued_hit, skip_hit, free_hit, write_hit;
  code_t [1:0] event_code;
  code_t issued_code, write_code;
  logic unused_status_bits;

  // Done-count pipelines, one per direction
  logic [1:0] event_valid;
  slot_t [1:0] event_slot;
  status_e [1:0] event_status;
  logic [1:0] stage_valid_q, last_valid_q;
  slot_t [1:0] stage_slot_q, last_slot_q;
  count_t [1:0] last_count_q, count_rdata, copy_rdata, issued_rdata;
  count_t [1:0] prev_count, new_count, issued_count;
  logic [1:0] arrived, count_done;

  // Issued pipeline
  logic issue_valid_q, issue_last_valid_q;
  slot_t issue_slot_q, issue_last_slot_q;
  count_t issue_count_q, issue_last_count_q, done_count;
  logic issue_dir, issue_done;

  assign event_valid  = {d2h_done_valid_i, h2d_done_valid_i};
  assign event_slot   = {d2h_done_i.slot, h2d_done_i.slot};
  assign event_status = {d2h_done_i.status, h2d_done_i.status};

  // Decode every slot number once
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      event_hit[d]  = decode(event_slot[d]);
      stage_hit[d]  = decode(stage_slot_q[d]);
      event_code[d] = event_status[d][CodeW-1:0];
    end
    issue_hit = decode(issue_slot_q);
    issued_hit = decode(issued_i.slot);
    skip_hit = decode(skip_slot_i);
    free_hit = decode(free_slot_i);
    write_hit = decode(slot_write_i.slot);
    issued_code = issued_i.status[CodeW-1:0];
    write_code = slot_write_i.status[CodeW-1:0];
  end

  assign unused_status_bits = ^{event_status[0][7:CodeW], event_status[1][7:CodeW],
                                issued_i.status[7:CodeW], slot_write_i.status[7:CodeW]};

  for (genvar d = 0; d < 2; d++) begin : g_dir
    // Count finished requests of the slot
    bsp_ram_1r1w #(
        .Width(CountW),
        .Depth(NumSlot)
    ) u_count_ram (
        .clk_i,
        .rd_en_i  (event_valid[d]),
        .rd_addr_i(event_slot[d]),
        .rd_data_o(count_rdata[d]),
        .wr_en_i  (stage_valid_q[d]),
        .wr_addr_i(stage_slot_q[d]),
        .wr_data_i(new_count[d])
    );

    // Copy read by the issued pipeline
    bsp_ram_1r1w #(
        .Width(CountW),
        .Depth(NumSlot)
    ) u_copy_ram (
        .clk_i,
        .rd_en_i  (issued_valid_i),
        .rd_addr_i(issued_i.slot),
        .rd_data_o(copy_rdata[d]),
        .wr_en_i  (stage_valid_q[d]),
        .wr_addr_i(stage_slot_q[d]),
        .wr_data_i(new_count[d])
    );

    // Issued count of the slot
    bsp_ram_1r1w #(
        .Width(CountW),
        .Depth(NumSlot)
    ) u_issued_ram (
        .clk_i,
        .rd_en_i  (event_valid[d]),
        .rd_addr_i(event_slot[d]),
        .rd_data_o(issued_rdata[d]),
        .wr_en_i  (issue_valid_q && issue_dir == 1'(d)),
        .wr_addr_i(issue_slot_q),
        .wr_data_i(issue_count_q)
    );

    // Forward writes the RAM read could not see
    always_comb begin
      if (last_valid_q[d] && last_slot_q[d] == stage_slot_q[d]) prev_count[d] = last_count_q[d];
      else if (|(valid_count_q & stage_hit[d])) prev_count[d] = count_rdata[d];
      else prev_count[d] = '0;
      new_count[d] = prev_count[d] + 1'b1;

      if (issue_valid_q && issue_slot_q == stage_slot_q[d]) issued_count[d] = issue_count_q;
      else if (issue_last_valid_q && issue_last_slot_q == stage_slot_q[d]) begin
        issued_count[d] = issue_last_count_q;
      end else issued_count[d] = issued_rdata[d];

      arrived[d] = (|(arrived_q & stage_hit[d]))
                   || (issue_valid_q && issue_slot_q == stage_slot_q[d]);
      count_done[d] = stage_valid_q[d] && arrived[d] && new_count[d] == issued_count[d];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q[d] <= 1'b0;
        stage_slot_q[d]  <= '0;
        last_valid_q[d]  <= 1'b0;
        last_slot_q[d]   <= '0;
        last_count_q[d]  <= '0;
      end else begin
        stage_valid_q[d] <= event_valid[d];
        if (event_valid[d]) stage_slot_q[d] <= event_slot[d];
        last_valid_q[d] <= stage_valid_q[d];
        last_slot_q[d]  <= stage_slot_q[d];
        last_count_q[d] <= new_count[d];
      end
    end
  end

  // Compare the issued count with the requests already finished
  always_comb begin
    issue_dir = |(dir_q & issue_hit);
    if (stage_valid_q[issue_dir] && stage_slot_q[issue_dir] == issue_slot_q) begin
      done_count = new_count[issue_dir];
    end else if (last_valid_q[issue_dir] && last_slot_q[issue_dir] == issue_slot_q) begin
      done_count = last_count_q[issue_dir];
    end else if (|(valid_count_q & issue_hit)) begin
      done_count = copy_rdata[issue_dir];
    end else begin
      done_count = '0;
    end
    issue_done = issue_valid_q && done_count == issue_count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_slot_q <= '0;
      issue_count_q <= '0;
      issue_last_valid_q <= 1'b0;
      issue_last_slot_q <= '0;
      issue_last_count_q <= '0;
    end else begin
      issue_valid_q <= issued_valid_i;
      if (issued_valid_i) begin
        issue_slot_q  <= issued_i.slot;
        issue_count_q <= issued_i.count;
      end
      issue_last_valid_q <= issue_valid_q;
      issue_last_slot_q  <= issue_slot_q;
      issue_last_count_q <= issue_count_q;
    end
  end

  // Update the per-slot flops, the first failure of a slot sticks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      valid_count_q <= '0;
      arrived_q <= '0;
      dir_q <= '0;
      code_q <= '0;
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        for (int d = 0; d < 2; d++) begin
          if (stage_valid_q[d] && stage_hit[d][s]) valid_count_q[s] <= 1'b1;
          if (count_done[d] && stage_hit[d][s]) done_q[s] <= 1'b1;
          if (event_valid[d] && event_hit[d][s] && event_code[d] != '0 && code_q[s] == '0) begin
            code_q[s] <= event_code[d];
          end
        end
        if (issue_valid_q && issue_hit[s]) arrived_q[s] <= 1'b1;
        if (issue_done && issue_hit[s]) done_q[s] <= 1'b1;
        if (issued_valid_i && issued_hit[s] && issued_code != '0 && code_q[s] == '0) begin
          code_q[s] <= issued_code;
        end
        if (skip_valid_i && skip_hit[s]) done_q[s] <= 1'b1;
        if (free_valid_i && free_hit[s]) done_q[s] <= 1'b0;
        if (slot_write_valid_i && write_hit[s]) begin
          done_q[s] <= slot_write_i.done;
          code_q[s] <= write_code;
          dir_q[s] <= slot_write_i.dir[0];
          valid_count_q[s] <= 1'b0;
          arrived_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlot; s++) status_o[s] = status_e'({{(8 - CodeW) {1'b0}}, code_q[s]});
  end

  assign done_o = done_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(TrackH2dLive, h2d_done_valid_i |-> !done_q[h2d_done_i.slot])
  `BSP_ASSERT(TrackD2hLive, d2h_done_valid_i |-> !done_q[d2h_done_i.slot])
  `BSP_ASSERT(TrackIssuedLive,
              issued_valid_i |-> !done_q[issued_i.slot] && !arrived_q[issued_i.slot])
  `BSP_ASSERT(TrackDirMatch, h2d_done_valid_i |-> !dir_q[h2d_done_i.slot])
  `BSP_ASSERT(TrackDirMatchD2h, d2h_done_valid_i |-> dir_q[d2h_done_i.slot])
  `BSP_ASSERT(TrackH2dCodeFits, h2d_done_valid_i |-> h2d_done_i.status[7:CodeW] == '0)
  `BSP_ASSERT(TrackD2hCodeFits, d2h_done_valid_i |-> d2h_done_i.status[7:CodeW] == '0)
  `BSP_ASSERT(TrackIssuedCodeFits, issued_valid_i |-> issued_i.status[7:CodeW] == '0)
  `BSP_ASSERT(TrackWriteCodeFits, slot_write_valid_i |-> slot_write_i.status[7:CodeW] == '0)
`endif

endmodule
