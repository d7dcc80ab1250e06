// Invalidation barrier proof

module bsp_xlat_inv_props
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
#(
    parameter int unsigned ReportLag = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       cmd_valid_i,
    input inv_cmd_t   cmd_i,
    input logic       cmd_pop_o,
    input func_mask_t inv_req_i,
    input func_mask_t inv_done_o,
    input func_mask_t old_busy_i,
    input func_mask_t flip_o,
    input logic [7:0] done_count_o,
    input func_mask_t pf_ended_q,
    input logic       all_ended_q
);

  localparam int unsigned CountW = 2;
  localparam int unsigned PopW = $clog2(NumFunc + 1);

  logic started_q;

  // Requests in flight by generation, current, previous and older
  (* anyseq *) func_mask_t issue;
  (* anyseq *) func_mask_t retire_current;
  (* anyseq *) func_mask_t retire_previous;
  func_mask_t current_q, previous_q, older_q;
  func_mask_t current_next;

  func_mask_t [ReportLag:0] previous_history;
  func_mask_t [ReportLag:0] flip_history;
  func_mask_t recent_flip;
  func_mask_t old_busy_q;

  func_mask_t request_open_q, request_flipped_q, request_prev_q;
  logic [NumFunc-1:0][CountW-1:0] command_open_q;
  func_mask_t command_flipped_q;
  logic [CountW-1:0] all_open_q;
  func_mask_t all_flipped_q;
  func_mask_t command_func;
  logic command_all;

  logic [7:0] done_count_prev_q;
  logic [PopW:0] ended_prev_q;
  logic [PopW:0] ended_now;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Hold the queue head until popped
  logic cmd_held_q;
  inv_cmd_t cmd_prev_q;
  always_ff @(posedge clk_i) begin
    cmd_held_q <= rst_ni && cmd_valid_i && !cmd_pop_o;
    cmd_prev_q <= cmd_i;
  end

  always_comb begin
    if (cmd_held_q) assume (cmd_valid_i && cmd_i == cmd_prev_q);
  end

  // Hold a teardown request until its done, then drop it
  func_mask_t req_prev_q, done_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_prev_q  <= '0;
      done_prev_q <= '0;
    end else begin
      req_prev_q  <= inv_req_i;
      done_prev_q <= inv_done_o;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assume ((req_prev_q & ~done_prev_q & ~inv_req_i) == '0);
      assume ((done_prev_q & inv_req_i) == '0);
    end
  end

  // Move generations on every flip
  always_comb current_next = current_q & ~retire_current | issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q  <= '0;
      previous_q <= '0;
      older_q    <= '0;
    end else begin
      current_q  <= current_next & ~flip_o;
      previous_q <= (previous_q & ~retire_previous & ~flip_o) | (current_next & flip_o);
      older_q    <= older_q | (previous_q & flip_o);
    end
  end

  // Delay holdings and flips by the reporting lag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_history <= '0;
      flip_history <= '0;
      old_busy_q <= '0;
    end else begin
      previous_history <= {previous_history[ReportLag-1:0], previous_q};
      flip_history <= {flip_history[ReportLag-1:0], flip_o};
      old_busy_q <= old_busy_i;
    end
  end

  always_comb begin
    recent_flip = '0;
    for (int unsigned d = 0; d <= ReportLag; d++) recent_flip |= flip_history[d];
  end

  // Units report old holdings at most ReportLag cycles late, and start reporting only after a flip
  always_comb begin
    if (started_q && rst_ni) begin
      assume ((previous_history[ReportLag-1] & ~old_busy_i) == '0);
      assume ((old_busy_i & ~old_busy_q & ~recent_flip) == '0);
    end
  end

  // Note a drain seen after the settle time since each flip
  localparam int unsigned SettleCycles = 4;
  logic [NumFunc-1:0][2:0] since_flip_q;
  func_mask_t drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_flip_q <= '1;
      drained_q <= '1;
    end else begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        if (flip_o[f]) begin
          since_flip_q[f] <= '0;
          drained_q[f] <= 1'b0;
        end else begin
          if (since_flip_q[f] != '1) since_flip_q[f] <= since_flip_q[f] + 1'b1;
          if (32'(since_flip_q[f]) >= SettleCycles && !old_busy_i[f]) drained_q[f] <= 1'b1;
        end
      end
    end
  end

  // Track teardown requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_open_q <= '0;
      request_flipped_q <= '0;
      request_prev_q <= '0;
    end else begin
      request_prev_q <= inv_req_i;
      request_open_q <= (request_open_q & ~inv_done_o) | (inv_req_i & ~request_prev_q);
      request_flipped_q <= (request_flipped_q | flip_o) & ~(inv_req_i & ~request_prev_q);
    end
  end

  // Track PF commands
  assign command_all  = cmd_i.scope != INV_RANGE && cmd_i.scope != INV_FUNC;
  assign command_func = func_mask_t'(1) << cmd_i.func;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_open_q <= '0;
      command_flipped_q <= '0;
      all_open_q <= '0;
      all_flipped_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        command_open_q[f] <= command_open_q[f] - CountW'(pf_ended_q[f])
                           + CountW'(cmd_pop_o && !command_all && command_func[f]);
        if (cmd_pop_o && !command_all && command_func[f]) command_flipped_q[f] <= 1'b0;
        else if (flip_o[f]) command_flipped_q[f] <= 1'b1;
      end
      all_open_q <= all_open_q - CountW'(all_ended_q) + CountW'(cmd_pop_o && command_all);
      all_flipped_q <= (cmd_pop_o && command_all) ? '0 : all_flipped_q | flip_o;
    end
  end

  // Count completions
  always_comb begin
    ended_now = (PopW + 1)'(all_ended_q);
    for (int unsigned f = 0; f < NumFunc; f++) ended_now += (PopW + 1)'(pf_ended_q[f]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_prev_q <= '0;
      ended_prev_q <= '0;
    end else begin
      done_count_prev_q <= done_count_o;
      ended_prev_q <= ended_now;
    end
  end

  // Check the barrier
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      InvNoOlderGeneration : assert (older_q == '0);
      InvFlipAfterDrain : assert ((flip_o & previous_q) == '0);
      InvFlipOldBusyLow : assert ((flip_o & ~drained_q) == '0);
      InvRequestDoneDrained :
      assert ((inv_done_o & ~(request_open_q & request_flipped_q & ~previous_q)) == '0);
      InvRequestDoneOldBusyLow : assert ((inv_done_o & old_busy_q) == '0);
      InvCommandDoneDrained : assert ((pf_ended_q & (command_flipped_q & ~previous_q)) == pf_ended_q);
      InvAllDoneDrained :
      assert (!all_ended_q || (all_open_q != '0 && all_flipped_q == '1 && previous_q == '0));
      InvDoneCount : assert (done_count_o == done_count_prev_q + 8'(ended_prev_q));
    end
  end

  // Reach every kind of completion
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      InvCoverRequestDone : cover (inv_done_o != '0 && request_flipped_q != '0);
      InvCoverCommandDone : cover (pf_ended_q != '0);
      InvCoverAllDone : cover (all_ended_q);
      InvCoverDrainWait : cover (flip_o != '0 && older_q == '0 && previous_q != '0);
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        InvCommandDoneOpen : assert (!pf_ended_q[f] || command_open_q[f] != '0);
      end
    end
  end

endmodule

bind bsp_xlat_inv bsp_xlat_inv_props u_props (
    .clk_i,
    .rst_ni,
    .cmd_valid_i,
    .cmd_i,
    .cmd_pop_o,
    .inv_req_i,
    .inv_done_o,
    .old_busy_i,
    .flip_o,
    .done_count_o,
    .pf_ended_q,
    .all_ended_q
);
