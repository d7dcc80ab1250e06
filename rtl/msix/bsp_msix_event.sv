// MSI-X event queues and scan

`include "bsp_assert.svh"

module bsp_msix_event
  import bsp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,

    // Function state
    input func_mask_t                                            msix_en_i,
    input func_mask_t                                            func_masked_i,
    input func_mask_t                                            deliver_i,
    input logic       [NumFunc*MsixVectors-1:0]                  vector_mask_i,
    input logic       [            NumFunc-1:0][MsixVectors-1:0] pending_i,

    // Function events
    input  logic        event_valid_i,
    output logic        event_ready_o,
    input  msix_event_t event_i,
    input  logic        event_masked_i,
    output logic        event_take_o,
    output logic        event_direct_o,

    // PF events
    input logic                inv_take_i,
    input logic                inv_masked_i,
    input logic [MsixVecW-1:0] inv_vector_i,
    input logic                fault_take_i,
    input logic                fault_masked_i,
    input logic [MsixVecW-1:0] fault_vector_i,

    // Room in the message slots
    input logic slot_free_i,
    input logic event_func_room_i,
    input logic scan_func_room_i,

    // Scan results
    output func_t                scan_func_o,
    output func_t                scan_next_func_o,
    output logic  [MsixVecW-1:0] scan_vector_o,
    output logic                 scan_alloc_o,
    output logic                 scan_pop_o,
    output logic                 head_masked_o,
    output logic  [MsixVecW-1:0] scan_head_o,
    output logic                 alloc_pending_o,
    output logic  [MsixVecW-1:0] pending_vector_o
);

  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventPtrW = $clog2(EventDepth);
  localparam int unsigned EventCountW = EventPtrW + 1;
  localparam int unsigned PfCountW = 8;

  typedef logic [MsixVecW-1:0] vector_t;
  typedef logic [MsixVectors-1:0] vec_mask_t;

  vector_t queue_q[NumFunc][EventDepth];
  logic [EventPtrW-1:0] queue_head_q[NumFunc];
  logic [EventCountW-1:0] queue_count_q[NumFunc];
  logic event_push;

  // Judge each event against the state of the cycle it arrives in
  assign event_ready_o = init_i && (queue_count_q[event_i.func] != EventCountW'(EventDepth));
  assign event_take_o = event_valid_i && event_ready_o;

  // Send at once when the function has nothing queued, else queue behind
  assign event_direct_o = event_take_o && msix_en_i[event_i.func] && !event_masked_i
                          && (queue_count_q[event_i.func] == '0) && slot_free_i
                          && event_func_room_i;
  assign event_push = event_take_o && msix_en_i[event_i.func] && !event_masked_i && !event_direct_o;

  // Scan
  typedef enum logic [1:0] {
    CAND_QUEUE,
    CAND_INV,
    CAND_FAULT,
    CAND_PENDING
  } cand_kind_e;

  func_t scan_q;
  logic [PfCountW-1:0] inv_count_q;
  logic [PfCountW-1:0] fault_count_q;
  func_mask_t has_work;
  func_mask_t work_q;
  func_t next_scan;
  logic scan_advance;

  logic look_queued;
  vector_t look_head;
  logic look_inv;
  logic look_fault;
  vec_mask_t look_pending;
  vector_t look_pending_vector;
  logic look_work;
  cand_kind_e look_kind;
  vector_t look_vector;

  logic cand_valid_q;
  cand_kind_e cand_kind_q;
  func_t cand_func_q;
  vector_t cand_vector_q;
  logic acted_q;
  func_t acted_func_q;

  logic cand_live;
  logic head_masked;
  logic room;
  logic scan_pop;
  logic alloc_inv;
  logic alloc_fault;
  logic alloc_pending;
  vector_t scan_vector;

  // Look at the scan function: queued events, PF events, then pending bits
  always_comb begin
    look_queued = msix_en_i[scan_q] && (queue_count_q[scan_q] != '0);
    look_head = queue_q[scan_q][queue_head_q[scan_q]];
    look_inv = (scan_q == '0) && (inv_count_q != '0) && deliver_i[0] && !inv_masked_i;
    look_fault = (scan_q == '0) && (fault_count_q != '0) && deliver_i[0] && !fault_masked_i;

    look_pending = pending_i[scan_q] & {MsixVectors{deliver_i[scan_q]}};
    for (int v = 0; v < MsixVectors; v++) begin
      if (vector_mask_i[{scan_q, MsixVecW'(v)}]) look_pending[v] = 1'b0;
    end
    look_pending_vector = '0;
    for (int v = MsixVectors - 1; v >= 0; v--) begin
      if (look_pending[v]) look_pending_vector = MsixVecW'(v);
    end

    look_work = look_queued || look_inv || look_fault || (look_pending != '0);
    look_kind = CAND_PENDING;
    look_vector = look_pending_vector;
    if (look_queued) begin
      look_kind   = CAND_QUEUE;
      look_vector = look_head;
    end else if (look_inv) begin
      look_kind = CAND_INV;
    end else if (look_fault) begin
      look_kind = CAND_FAULT;
    end
  end

  // Register the candidate of the scan function
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q  <= 1'b0;
      cand_kind_q   <= CAND_QUEUE;
      cand_func_q   <= '0;
      cand_vector_q <= '0;
      acted_q       <= 1'b0;
      acted_func_q  <= '0;
    end else begin
      cand_valid_q  <= look_work;
      cand_kind_q   <= look_kind;
      cand_func_q   <= scan_q;
      cand_vector_q <= look_vector;
      acted_q       <= scan_pop || alloc_inv || alloc_fault || alloc_pending;
      acted_func_q  <= cand_func_q;
    end
  end

  // Check the candidate against the state of this cycle. A candidate looked up in the cycle
  // its function last acted predates that step, so it waits for the next look.
  assign cand_live = cand_valid_q && !(acted_q && acted_func_q == cand_func_q);
  assign head_masked = func_masked_i[cand_func_q] || vector_mask_i[{cand_func_q, cand_vector_q}];
  assign room = !event_direct_o && slot_free_i && scan_func_room_i;

  always_comb begin
    scan_pop = 1'b0;
    alloc_inv = 1'b0;
    alloc_fault = 1'b0;
    alloc_pending = 1'b0;
    scan_vector = cand_vector_q;
    unique case (cand_kind_q)
      CAND_QUEUE: begin
        scan_pop = cand_live && msix_en_i[cand_func_q] && (queue_count_q[cand_func_q] != '0)
                   && (head_masked || room);
      end
      CAND_INV: begin
        scan_vector = inv_vector_i;
        alloc_inv = cand_live && (cand_func_q == '0) && (inv_count_q != '0) && deliver_i[0]
                    && !inv_masked_i && room;
      end
      CAND_FAULT: begin
        scan_vector = fault_vector_i;
        alloc_fault = cand_live && (cand_func_q == '0) && (fault_count_q != '0) && deliver_i[0]
                      && !fault_masked_i && room;
      end
      default: begin
        alloc_pending = cand_live && deliver_i[cand_func_q]
                        && pending_i[cand_func_q][cand_vector_q]
                        && !vector_mask_i[{cand_func_q, cand_vector_q}] && room;
      end
    endcase
  end

  assign scan_alloc_o = (scan_pop && !head_masked) || alloc_inv || alloc_fault || alloc_pending;

  // Move on when the function has no work or no room for a message
  assign scan_advance = !look_work
                        || (cand_valid_q && cand_func_q == scan_q && !scan_func_room_i);

  assign scan_func_o = cand_func_q;
  assign scan_next_func_o = scan_q;
  assign scan_vector_o = scan_vector;
  assign scan_pop_o = scan_pop;
  assign head_masked_o = head_masked;
  assign scan_head_o = cand_vector_q;
  assign alloc_pending_o = alloc_pending;
  assign pending_vector_o = cand_vector_q;

  // Note every function with work, so the scan jumps to the next one
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      has_work[f] = msix_en_i[f] && ((queue_count_q[f] != '0)
                    || (deliver_i[f]
                        && ((pending_i[f] & ~vector_mask_i[f*MsixVectors+:MsixVectors]) != '0)));
    end
    has_work[0] = has_work[0] || (inv_count_q != '0) || (fault_count_q != '0);
  end

  always_comb begin
    func_mask_t after;
    after = work_q & ~((func_mask_t'(2) << scan_q) - 1'b1);
    next_scan = scan_q + 1'b1;
    for (int f = NumFunc - 1; f >= 0; f--) begin
      if (work_q[f]) next_scan = func_t'(f);
    end
    if (after != '0) begin
      for (int f = NumFunc - 1; f >= 0; f--) begin
        if (after[f]) next_scan = func_t'(f);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      work_q <= '0;
    end else begin
      work_q <= has_work;
      if (scan_advance) scan_q <= next_scan;
    end
  end

  // Count PF events waiting for a slot. The counts saturate at 255, and PF events beyond that
  // merge with those waiting.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_count_q   <= '0;
      fault_count_q <= '0;
    end else if (!msix_en_i[0]) begin
      inv_count_q   <= '0;
      fault_count_q <= '0;
    end else begin
      if (inv_take_i && !inv_masked_i && !func_masked_i[0] && (inv_count_q != '1)) begin
        inv_count_q <= inv_count_q + 1'b1 - PfCountW'(alloc_inv);
      end else begin
        inv_count_q <= inv_count_q - PfCountW'(alloc_inv);
      end
      if (fault_take_i && !fault_masked_i && !func_masked_i[0] && (fault_count_q != '1)) begin
        fault_count_q <= fault_count_q + 1'b1 - PfCountW'(alloc_fault);
      end else begin
        fault_count_q <= fault_count_q - PfCountW'(alloc_fault);
      end
    end
  end

  // Keep queued events per function
  always_ff @(posedge clk_i) begin
    if (event_push) begin
      queue_q[event_i.func][queue_head_q[event_i.func] + EventPtrW'(queue_count_q[event_i.func])]
        <= event_i.vector;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NumFunc; f++) begin
        queue_head_q[f]  <= '0;
        queue_count_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (!msix_en_i[f]) begin
          queue_head_q[f]  <= '0;
          queue_count_q[f] <= '0;
        end else begin
          if (scan_pop && cand_func_q == func_t'(f)) queue_head_q[f] <= queue_head_q[f] + 1'b1;
          queue_count_q[f] <= queue_count_q[f]
                              + EventCountW'(event_push && event_i.func == func_t'(f))
                              - EventCountW'(scan_pop && cand_func_q == func_t'(f));
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic queue_over;
  logic pending_masked;

  always_comb begin
    queue_over = 1'b0;
    for (int f = 0; f < NumFunc; f++) begin
      if (queue_count_q[f] > EventCountW'(EventDepth)) queue_over = 1'b1;
    end
  end

  assign pending_masked = vector_mask_i[{cand_func_q, cand_vector_q}];

  `BSP_ASSERT(MsixQueueBound, !queue_over)
  `BSP_ASSERT(MsixPopHead, scan_pop |-> cand_vector_q == queue_q[cand_func_q][queue_head_q[cand_func_q]])
  `BSP_ASSERT(MsixPendingDeliverable, alloc_pending |-> deliver_i[cand_func_q] && !pending_masked)
  `BSP_ASSERT(MsixPendingWasSet, alloc_pending |-> pending_i[cand_func_q][cand_vector_q])
  `BSP_COVER(MsixCoverUnmaskSend, alloc_pending)
  `BSP_COVER(MsixCoverQueued, event_push)
  `BSP_COVER(MsixCoverHeadMasked, scan_pop && head_masked)
`endif

endmodule
