// Controller sideband model

module bsp_sideband_bfm
  import bsp_pkg::*;
  import bsp_tb_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  output logic                    sb_vf_enable_o,
  output logic [15:0]             sb_num_vfs_o,
  output func_mask_t              sb_bme_o,
  output func_mask_t              sb_mse_o,
  output logic [NumFunc-1:0][2:0] sb_mps_o,
  output logic [NumFunc-1:0][2:0] sb_mrrs_o,
  output func_mask_t              sb_msix_en_o,
  output func_mask_t              sb_msix_mask_o,
  output func_mask_t              sb_flr_o,
  input  func_mask_t              sb_flr_done_i
);

  // Cycles at which FLR requests and FLR done were seen
  longint unsigned flr_request_log[int][$];
  longint unsigned flr_done_log[int][$];

  // Hold an FLR request until its done, or pulse it for one cycle
  bit flr_hold = 0;

  // FLR bits to raise and drop, gathered from every caller and driven together
  func_mask_t flr_raise;
  func_mask_t flr_drop;

  initial begin
    sb_vf_enable_o = 1'b0;
    sb_num_vfs_o = '0;
    sb_bme_o = '0;
    sb_mse_o = '0;
    sb_mps_o = '0;
    sb_mrrs_o = '0;
    sb_msix_en_o = '0;
    sb_msix_mask_o = '0;
    sb_flr_o = '0;
    flr_raise = '0;
    flr_drop = '0;
  end

  // Drive the FLR bits from one place, because nonblocking writes to single bits from
  // concurrent task calls can overwrite each other in the simulator
  /* verilator lint_off BLKSEQ */
  always @(negedge clk_i) begin
    sb_flr_o <= (sb_flr_o | flr_raise) & ~flr_drop;
    flr_raise = '0;
    flr_drop = '0;
  end
  /* verilator lint_on BLKSEQ */

  // Apply one change at the next edge
  task automatic set_vfs(input bit enable, input int count);
    @(posedge clk_i);
    sb_vf_enable_o <= enable;
    sb_num_vfs_o <= 16'(count);
    model_vfs(enable, count);
  endtask

  task automatic set_function(input int func, input bit bme, input bit mse, input int mps,
                              input int mrrs);
    @(posedge clk_i);
    sb_bme_o[func] <= bme;
    sb_mse_o[func] <= mse;
    sb_mps_o[func] <= 3'(mps);
    sb_mrrs_o[func] <= 3'(mrrs);
    model_sideband(func, bme, mse, sb_msix_en_o[func], sb_msix_mask_o[func], mps, mrrs);
  endtask

  task automatic set_bme(input int func, input bit bme);
    @(posedge clk_i);
    sb_bme_o[func] <= bme;
    model_sideband(func, bme, sb_mse_o[func], sb_msix_en_o[func], sb_msix_mask_o[func],
                   int'(sb_mps_o[func]), int'(sb_mrrs_o[func]));
  endtask

  task automatic set_msix(input int func, input bit enable, input bit mask);
    @(posedge clk_i);
    sb_msix_en_o[func] <= enable;
    sb_msix_mask_o[func] <= mask;
    model_sideband(func, sb_bme_o[func], sb_mse_o[func], enable, mask, int'(sb_mps_o[func]),
                   int'(sb_mrrs_o[func]));
  endtask

  task automatic flr(input int func);
    @(posedge clk_i);
    flr_now(func);
  endtask

  // Raise the request after the edge just passed, for a caller woken by an event at that edge
  task automatic flr_now(input int func);
    flr_raise[func] = 1'b1;
    flr_request_log[func].push_back(cycle);
    model_flr(func);
    if (flr_hold) begin
      while (!sb_flr_done_i[func]) @(posedge clk_i);
    end else begin
      @(posedge clk_i);
    end
    flr_drop[func] = 1'b1;
  endtask

  // Change bus mastering at once, for a caller woken at a falling edge
  function automatic void set_bme_now(input int func, input bit bme);
    sb_bme_o[func] <= bme;
    model_sideband(func, bme, sb_mse_o[func], sb_msix_en_o[func], sb_msix_mask_o[func],
                   int'(sb_mps_o[func]), int'(sb_mrrs_o[func]));
  endfunction

  // Raise a lone FLR request at once, for a caller woken at a falling edge. The FLR driver may run
  // before or after the caller at this edge, so the bit goes to both the output and flr_raise.
  // A drop of another function's request at the same edge can be lost.
  task automatic flr_at_falling_edge(input int func);
    flr_raise[func] = 1'b1;
    sb_flr_o <= sb_flr_o | flr_raise;
    flr_request_log[func].push_back(cycle);
    model_flr(func);
    @(posedge clk_i);
    flr_drop[func] = 1'b1;
  endtask

  // PF FLR as the controller applies it, with VF Enable, bus mastering, memory space and MSI-X
  // Enable of every function cleared in the cycle of the request
  task automatic flr_pf_clear_all();
    @(posedge clk_i);
    sb_vf_enable_o <= 1'b0;
    sb_bme_o <= '0;
    sb_mse_o <= '0;
    sb_msix_en_o <= '0;
    flr_raise[0] = 1'b1;
    flr_request_log[0].push_back(cycle);
    model_flr(0);
    model_vfs(0, int'(sb_num_vfs_o));
    for (int f = 0; f < int'(NumFunc); f++)
      model_sideband(f, 0, 0, 0, sb_msix_mask_o[f], int'(sb_mps_o[f]), int'(sb_mrrs_o[f]));
    @(posedge clk_i);
    flr_drop[0] = 1'b1;
  endtask

  // Tell a fresh model what the sideband holds now
  function automatic void mirror();
    model_vfs(sb_vf_enable_o, int'(sb_num_vfs_o));
    for (int f = 0; f < int'(NumFunc); f++)
      model_sideband(f, sb_bme_o[f], sb_mse_o[f], sb_msix_en_o[f], sb_msix_mask_o[f],
                     int'(sb_mps_o[f]), int'(sb_mrrs_o[f]));
  endfunction

  function automatic int flr_done_count(int func);
    return flr_done_log.exists(func) ? flr_done_log[func].size() : 0;
  endfunction

  // Capture FLR done
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int f = 0; f < int'(NumFunc); f++) begin
        if (sb_flr_done_i[f]) begin
          flr_done_log[f].push_back(cycle);
          tb_note($sformatf("FLR done f%0d", f));
        end
      end
    end
  end

endmodule
