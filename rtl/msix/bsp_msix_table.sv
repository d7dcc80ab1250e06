// MSI-X table and registers

`include "bsp_assert.svh"

module bsp_msix_table
  import bsp_pkg::*;
#(
    localparam int unsigned NumEntry = NumFunc * MsixVectors,
    localparam int unsigned EntryW   = FuncW + MsixVecW
) (
    input logic clk_i,
    input logic rst_ni,

    // Register bus
    input  logic     reg_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_ack_o,
    output reg_rsp_t reg_rsp_o,

    // State kept outside the table
    input  logic       [ NumFunc-1:0][MsixVectors-1:0] pending_i,
    input  func_mask_t                                 func_scrub_i,
    output logic       [NumEntry-1:0]                  vector_mask_o,
    output logic                                       mask_write_o,
    output logic       [  EntryW-1:0]                  mask_entry_o,
    output logic                                       mask_value_o,
    output logic       [MsixVecW-1:0]                  inv_vector_o,
    output logic                                       inv_enable_o,
    output logic       [MsixVecW-1:0]                  fault_vector_o,
    output logic                                       fault_enable_o,

    // Entry reads for messages, data one cycle after the grant
    input  logic                    fill_valid_i,
    input  logic       [EntryW-1:0] fill_entry_i,
    output logic                    fill_ready_o,
    output host_addr_t              fill_addr_o,
    output logic       [      31:0] fill_data_o
);

  localparam logic [15:0] TableEnd = FnMsixTable + 16'(MsixVectors * 16);
  localparam int unsigned NumWord = 3;

  typedef logic [EntryW-1:0] entry_t;

  logic                        entry_valid_q  [NumEntry];
  logic   [NumEntry-1:0]       vector_mask_q;

  // Storage

  logic                        ram_rd_en;
  entry_t                      ram_rd_addr;
  logic   [ NumWord-1:0]       ram_wr_en;
  entry_t                      ram_wr_addr;
  logic   [ NumWord-1:0][31:0] ram_wr_data;
  logic   [ NumWord-1:0][31:0] ram_rd_data;
  logic   [ NumWord-1:0][31:0] read_word;
  logic   [ NumWord-1:0]       forward_q;
  logic   [ NumWord-1:0][31:0] forward_data_q;
  logic                        read_valid_q;

  for (genvar w = 0; w < NumWord; w++) begin : g_word
    bsp_ram_1r1w #(
        .Width(32),
        .Depth(NumEntry)
    ) u_ram (
        .clk_i,
        .rd_en_i  (ram_rd_en),
        .rd_addr_i(ram_rd_addr),
        .rd_data_o(ram_rd_data[w]),
        .wr_en_i  (ram_wr_en[w]),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data[w])
    );
  end

  // Bypass a write to the entry being read, because the RAM returns old data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
      forward_data_q <= '0;
      read_valid_q <= 1'b0;
    end else if (ram_rd_en) begin
      read_valid_q <= entry_valid_q[ram_rd_addr];
      for (int w = 0; w < NumWord; w++) begin
        forward_q[w] <= ram_wr_en[w] && (ram_wr_addr == ram_rd_addr);
        forward_data_q[w] <= ram_wr_data[w];
      end
    end
  end

  // Read an entry that was never written as its reset value
  always_comb begin
    for (int w = 0; w < NumWord; w++) begin
      if (forward_q[w]) read_word[w] = forward_data_q[w];
      else if (read_valid_q) read_word[w] = ram_rd_data[w];
      else read_word[w] = '0;
    end
  end

  assign fill_addr_o = {read_word[1], read_word[0]};
  assign fill_data_o = read_word[2];

  // Register decode

  logic                table_sel;
  logic                pba_sel;
  logic                pf_vector_sel;
  logic                high_qword;
  entry_t              reg_entry;
  logic                reg_read_start;
  logic                reg_read_busy;
  logic                reg_issue_q;
  logic                reg_data_q;
  logic                reg_done_q;
  entry_t              reg_entry_q;
  logic                reg_high_q;
  logic         [63:0] reg_rdata_q;
  logic                other_read_start;
  logic                other_done_q;
  reg_rsp_t            other_rsp_q;
  logic                table_write;
  logic         [ 1:0] full_dword;
  logic                unused_addr_bits;

  assign table_sel = !reg_req_i.mgmt && (reg_req_i.addr >= FnMsixTable)
                     && (reg_req_i.addr < TableEnd);
  assign pba_sel = !reg_req_i.mgmt && (reg_req_i.addr == FnMsixPba);
  assign pf_vector_sel = reg_req_i.mgmt && (reg_req_i.addr == MgPfVector);
  assign high_qword = reg_req_i.addr[3];
  assign reg_entry = {reg_req_i.func, reg_req_i.addr[7:4]};
  assign full_dword = {&reg_req_i.wstrb[7:4], &reg_req_i.wstrb[3:0]};
  assign table_write = reg_valid_i && table_sel && reg_req_i.write;
  assign reg_read_busy = reg_issue_q || reg_data_q || reg_done_q;
  assign reg_read_start = reg_valid_i && table_sel && !reg_req_i.write && !reg_read_busy;
  assign unused_addr_bits = ^{reg_req_i.addr[2:0]};

  // Step a table read through request, RAM and data registers. The register bus holds the
  // request until the ack, and a read that is not taken on its ack starts again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_issue_q <= 1'b0;
      reg_data_q  <= 1'b0;
      reg_done_q  <= 1'b0;
      reg_entry_q <= '0;
      reg_high_q  <= 1'b0;
      reg_rdata_q <= '0;
    end else begin
      reg_issue_q <= reg_read_start;
      reg_data_q  <= reg_issue_q;
      reg_done_q  <= reg_data_q;
      if (reg_read_start) begin
        reg_entry_q <= reg_entry;
        reg_high_q  <= high_qword;
      end
      if (reg_data_q) begin
        if (reg_high_q) reg_rdata_q <= {31'b0, vector_mask_q[reg_entry_q], read_word[2]};
        else reg_rdata_q <= {read_word[1], read_word[0]};
      end
    end
  end

  // Register the other reads for one cycle, because the PBA is picked by the request's function
  assign other_read_start = reg_valid_i && !table_sel && !reg_req_i.write && !other_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_done_q <= 1'b0;
      other_rsp_q  <= '0;
    end else begin
      other_done_q <= other_read_start;
      if (other_read_start) begin
        other_rsp_q <= '0;
        if (pba_sel) other_rsp_q.rdata <= 64'(pending_i[reg_req_i.func]);
        else if (pf_vector_sel) begin
          other_rsp_q.rdata[3:0] <= inv_vector_o;
          other_rsp_q.rdata[4] <= inv_enable_o;
          other_rsp_q.rdata[11:8] <= fault_vector_o;
          other_rsp_q.rdata[12] <= fault_enable_o;
        end else other_rsp_q.err <= 1'b1;
      end
    end
  end

  assign fill_ready_o = !reg_issue_q;
  assign ram_rd_en = reg_issue_q || fill_valid_i;
  assign ram_rd_addr = reg_issue_q ? reg_entry_q : fill_entry_i;

  // Answer writes at once, table reads three cycles later and other reads one cycle later
  always_comb begin
    reg_ack_o = 1'b0;
    reg_rsp_o = '0;
    if (reg_valid_i) begin
      if (reg_req_i.write) begin
        reg_ack_o = 1'b1;
        reg_rsp_o.err = !table_sel && !pba_sel && !pf_vector_sel;
      end else if (table_sel) begin
        reg_ack_o = reg_done_q;
        reg_rsp_o.rdata = reg_rdata_q;
      end else begin
        reg_ack_o = other_done_q;
        reg_rsp_o = other_rsp_q;
      end
    end
  end

  // Register writes

  // Write whole dwords only, and fill a new entry with zeros around them
  always_comb begin
    ram_wr_en = '0;
    ram_wr_addr = reg_entry;
    ram_wr_data[0] = (!high_qword && full_dword[0]) ? {reg_req_i.wdata[31:2], 2'b00} : '0;
    ram_wr_data[1] = (!high_qword && full_dword[1]) ? reg_req_i.wdata[63:32] : '0;
    ram_wr_data[2] = (high_qword && full_dword[0]) ? reg_req_i.wdata[31:0] : '0;
    if (table_write && (|full_dword)) begin
      if (!entry_valid_q[reg_entry]) ram_wr_en = '1;
      else if (high_qword) ram_wr_en[2] = full_dword[0];
      else ram_wr_en[1:0] = full_dword;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_vector_o   <= '0;
      inv_enable_o   <= 1'b0;
      fault_vector_o <= '0;
      fault_enable_o <= 1'b0;
    end else if (reg_valid_i && pf_vector_sel && reg_req_i.write) begin
      if (reg_req_i.wstrb[0]) begin
        inv_vector_o <= reg_req_i.wdata[3:0];
        inv_enable_o <= reg_req_i.wdata[4];
      end
      if (reg_req_i.wstrb[1]) begin
        fault_vector_o <= reg_req_i.wdata[11:8];
        fault_enable_o <= reg_req_i.wdata[12];
      end
    end
  end

  // Track written entries and vector masks, a scrub clears a function at once
  assign mask_write_o = table_write && high_qword && full_dword[1];
  assign mask_entry_o = reg_entry;
  assign mask_value_o = reg_req_i.wdata[32];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NumEntry; e++) entry_valid_q[e] <= 1'b0;
      vector_mask_q <= '1;
    end else begin
      if (|ram_wr_en) entry_valid_q[ram_wr_addr] <= 1'b1;
      if (mask_write_o) vector_mask_q[reg_entry] <= mask_value_o;
      for (int f = 0; f < NumFunc; f++) begin
        if (func_scrub_i[f]) begin
          for (int v = 0; v < MsixVectors; v++) begin
            entry_valid_q[f*MsixVectors+v] <= 1'b0;
            vector_mask_q[f*MsixVectors+v] <= 1'b1;
          end
        end
      end
    end
  end

  assign vector_mask_o = vector_mask_q;

  // Checks

`ifndef SYNTHESIS
  `BSP_ASSERT(TableAckWithValid, reg_ack_o |-> reg_valid_i)
  `BSP_ASSERT(TableReadHeld, reg_read_busy |-> reg_valid_i && table_sel && !reg_req_i.write)
  `BSP_ASSERT(TableReadEntryHeld, reg_read_busy |-> reg_entry == reg_entry_q)
  `BSP_ASSERT(TableOnePortUser, !(reg_issue_q && fill_valid_i && fill_ready_o))
  `BSP_COVER(TableCoverForward, |forward_q)
`endif

endmodule
