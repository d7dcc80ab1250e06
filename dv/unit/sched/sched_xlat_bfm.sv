// Translation responder for the scheduler testbench

module sched_xlat_bfm
  import bsp_pkg::*;
  import sched_tb_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  xlat_req_t  req_i,
    output logic       rsp_valid_o,
    output xlat_rsp_t  rsp_o,
    input  func_mask_t epoch_i
);

  typedef struct {
    xlat_req_t req;
    longint unsigned due;
  } pending_t;

  // Settings the tests change
  map_e map_mode[NumFunc];
  host_addr_t fault_lo[NumFunc];
  host_addr_t fault_hi[NumFunc];
  int ready_pct = 100;
  int retry_pct = 0;
  int min_latency = 2;
  int max_latency = 20;

  // Observations
  int requests[NumFunc];
  int retries;
  pending_t pending[$];
  longint unsigned cycle;

  initial begin
    for (int f = 0; f < NumFunc; f++) begin
      map_mode[f] = MAP_4K;
      fault_lo[f] = '1;
      fault_hi[f] = '0;
    end
  end

  task automatic clear_counts();
    for (int f = 0; f < NumFunc; f++) requests[f] = 0;
    retries = 0;
  endtask

  // Accept lookups and answer them out of order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= #0.2 1'b0;
      rsp_valid_o <= #0.2 1'b0;
      rsp_o <= #0.2 '0;
      pending.delete();
      cycle <= 0;
    end else begin
      int due[$];
      logic valid;
      xlat_rsp_t rsp;
      cycle <= cycle + 1;
      if (req_valid_i && req_ready_o) begin
        pending_t entry;
        entry.req = req_i;
        entry.due = cycle + longint'(min_latency + $urandom_range(max_latency - min_latency));
        pending.push_back(entry);
        requests[req_i.func]++;
      end
      req_ready_o <= #0.2 ($urandom_range(99) < ready_pct);

      // Answer one due lookup, chosen at random
      due.delete();
      valid = 1'b0;
      rsp   = '0;
      for (int i = 0; i < pending.size(); i++) if (pending[i].due <= cycle) due.push_back(i);
      if (due.size() != 0) begin
        int pick;
        int f;
        xlat_req_t req;
        pick = due[$urandom_range(due.size()-1)];
        req  = pending[pick].req;
        pending.delete(pick);
        f = int'(req.func);
        rsp.id = req.id;
        if ($urandom_range(99) < retry_pct) begin
          rsp.retry = 1'b1;
          retries++;
        end else if (req.iova >= fault_lo[f] && req.iova <= fault_hi[f]) begin
          rsp.fault = XF_INVALID;
        end else begin
          rsp.leaf = make_leaf(f, req.iova, map_mode[f], epoch_i[f]);
        end
        valid = 1'b1;
      end

      // Drive each output once, as two delayed writes of one signal may land in either order
      rsp_valid_o <= #0.2 valid;
      rsp_o <= #0.2 rsp;
    end
  end

endmodule
