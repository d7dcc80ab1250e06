// MSI-X tables and message delivery

`include "bsp_assert.svh"

module bsp_msix
  import bsp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  output logic                   init_done_o,

  // Register bus
  input  logic                   reg_valid_i,
  input  reg_req_t               reg_req_i,
  output logic                   reg_ack_o,
  output reg_rsp_t               reg_rsp_o,

  // Function state
  input  func_mask_t             func_bme_i,
  input  func_mask_t             func_teardown_i,
  input  func_mask_t             func_scrub_i,
  input  func_sb_t [NumFunc-1:0] func_sb_i,
  input  func_mask_t             epoch_i,

  // Events
  input  logic                   event_valid_i,
  output logic                   event_ready_o,
  input  msix_event_t            event_i,
  input  logic                   inv_event_i,
  input  logic                   fault_event_i,

  // Translation of message addresses
  output logic                   xlat_req_valid_o,
  input  logic                   xlat_req_ready_i,
  output xlat_req_t              xlat_req_o,
  input  logic                   xlat_rsp_valid_i,
  input  xlat_rsp_t              xlat_rsp_i,

  // Messages to RQ
  output logic                   msi_hdr_valid_o,
  input  logic                   msi_hdr_ready_i,
  output rq_hdr_t                msi_hdr_o,
  input  logic                   msi_drop_i,
  output logic                   msi_data_valid_o,
  input  logic                   msi_data_ready_i,
  output rq_beat_t               msi_data_o,

  // Holdings
  output func_mask_t             old_busy_o,

  // Faults
  output logic                   fault_valid_o,
  output fault_t                 fault_o
);

  localparam int unsigned NumEntry = NumFunc * MsixVectors;
  localparam int unsigned EntryW = FuncW + MsixVecW;
  localparam int unsigned NumMsg = 16;
  localparam int unsigned MsgW = $clog2(NumMsg);
  localparam int unsigned MsgPerFunc = 4;
  localparam int unsigned MsgCountW = $clog2(NumMsg + 1);
  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventPtrW = $clog2(EventDepth);
  localparam int unsigned EventCountW = EventPtrW + 1;
  localparam int unsigned PfCountW = 4;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatFillW = $clog2(BeatDepth + 1);

  typedef logic [MsixVecW-1:0] vector_t;
  typedef logic [MsixVectors-1:0] vec_mask_t;

  typedef enum logic [2:0] {
    MS_FREE,
    MS_FILL,
    MS_READ,
    MS_XLAT,
    MS_XOUT,
    MS_XWAIT,
    MS_READY,
    MS_SEND
  } msg_state_e;

  typedef struct packed {
    msg_state_e state;
    func_t      func;
    vector_t    vector;
    host_addr_t addr;
    logic [31:0] data;
    func_t      xfunc;
    logic       perm_ok;
    logic       epoch;
    logic       cancel;
  } msg_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  lane;
  } beat_t;

  // Function state

  func_mask_t msix_en;
  func_mask_t func_masked;
  func_mask_t deliver;
  func_mask_t was_masked_q;
  logic       init_q;

  // Treat teardown as disabled and a bus-master clear as masked
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      msix_en[f] = func_sb_i[f].msix_en && !func_teardown_i[f];
      func_masked[f] = func_sb_i[f].msix_mask || !func_bme_i[f];
      deliver[f] = msix_en[f] && !func_masked[f];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
      was_masked_q <= '1;
    end else begin
      init_q <= 1'b1;
      was_masked_q <= func_masked;
    end
  end

  assign init_done_o = init_q;

  // Table

  logic [NumFunc-1:0][MsixVectors-1:0] pending_q;
  logic [NumEntry-1:0] vector_mask;
  vector_t    inv_vector;
  logic       inv_enable;
  vector_t    fault_vector;
  logic       fault_enable;
  logic       fill_valid;
  logic [EntryW-1:0] fill_entry;
  logic       fill_ready;
  host_addr_t fill_addr;
  logic [31:0] fill_data;

  bsp_msix_table u_table (
    .clk_i,
    .rst_ni,
    .reg_valid_i,
    .reg_req_i,
    .reg_ack_o,
    .reg_rsp_o,
    .pending_i     (pending_q),
    .func_scrub_i,
    .vector_mask_o (vector_mask),
    .inv_vector_o  (inv_vector),
    .inv_enable_o  (inv_enable),
    .fault_vector_o(fault_vector),
    .fault_enable_o(fault_enable),
    .fill_valid_i  (fill_valid),
    .fill_entry_i  (fill_entry),
    .fill_ready_o  (fill_ready),
    .fill_addr_o   (fill_addr),
    .fill_data_o   (fill_data)
  );

  // Message slots

  msg_t       msg_q [NumMsg];
  logic [NumMsg-1:0] slot_free;
  logic [MsgW-1:0] free_index;
  logic [MsgCountW-1:0] event_func_count;
  logic [MsgCountW-1:0] scan_func_count;
  func_t      scan_q;

  // Find a free slot and count the slots of the two candidate functions
  always_comb begin
    event_func_count = '0;
    scan_func_count = '0;
    free_index = '0;
    for (int m = 0; m < NumMsg; m++) begin
      slot_free[m] = (msg_q[m].state == MS_FREE);
      if (!slot_free[m] && msg_q[m].func == event_i.func) event_func_count += 1'b1;
      if (!slot_free[m] && msg_q[m].func == scan_q) scan_func_count += 1'b1;
    end
    for (int m = NumMsg - 1; m >= 0; m--) begin
      if (slot_free[m]) free_index = MsgW'(m);
    end
  end

  // Events

  vector_t    queue_q [NumFunc][EventDepth];
  logic [EventPtrW-1:0] queue_head_q [NumFunc];
  logic [EventCountW-1:0] queue_count_q [NumFunc];
  logic       event_take;
  logic       event_masked;
  logic       event_direct;
  logic       event_push;
  logic       inv_take;
  logic       inv_vector_masked;
  logic       fault_vector_masked;
  logic       fault_take;

  // Judge each event against the state of the cycle it arrives in
  assign event_ready_o = init_q && (queue_count_q[event_i.func] != EventCountW'(EventDepth));
  assign event_take = event_valid_i && event_ready_o;

  // Merge an event in the cycle the function mask clears with the pending message
  assign event_masked = func_masked[event_i.func] || vector_mask[{event_i.func, event_i.vector}]
                        || (was_masked_q[event_i.func] && pending_q[event_i.func][event_i.vector]);

  // Send at once when the function has nothing queued, else queue behind
  assign event_direct = event_take && msix_en[event_i.func] && !event_masked
                        && (queue_count_q[event_i.func] == '0) && (|slot_free)
                        && (event_func_count < MsgCountW'(MsgPerFunc));
  assign event_push = event_take && msix_en[event_i.func] && !event_masked && !event_direct;

  assign inv_vector_masked = vector_mask[{FuncW'(0), inv_vector}];
  assign fault_vector_masked = vector_mask[{FuncW'(0), fault_vector}];
  assign inv_take = inv_event_i && inv_enable && msix_en[0];
  assign fault_take = fault_event_i && fault_enable && msix_en[0];

  // Scan

  logic       scan_queued;
  vector_t    scan_head;
  logic       head_masked;
  logic [PfCountW-1:0] inv_count_q;
  logic [PfCountW-1:0] fault_count_q;
  logic       pf_inv_ready;
  logic       pf_fault_ready;
  vec_mask_t  scan_pending;
  vector_t    pending_vector;
  logic       room;
  logic       scan_alloc;
  logic       scan_pop;
  logic       alloc_inv;
  logic       alloc_fault;
  logic       alloc_pending;
  vector_t    scan_vector;
  logic       scan_advance;
  func_mask_t has_work;
  func_mask_t work_q;
  func_t      next_scan;

  // Look at one function a cycle: queued events, PF events, then pending bits
  always_comb begin
    scan_queued = (queue_count_q[scan_q] != '0);
    scan_head = queue_q[scan_q][queue_head_q[scan_q]];
    head_masked = func_masked[scan_q] || vector_mask[{scan_q, scan_head}];
    pf_inv_ready = (scan_q == '0) && (inv_count_q != '0) && deliver[0] && !inv_vector_masked;
    pf_fault_ready = (scan_q == '0) && (fault_count_q != '0) && deliver[0]
                     && !fault_vector_masked;

    scan_pending = pending_q[scan_q] & {MsixVectors{deliver[scan_q]}};
    for (int v = 0; v < MsixVectors; v++) begin
      if (vector_mask[{scan_q, MsixVecW'(v)}]) scan_pending[v] = 1'b0;
    end
    pending_vector = '0;
    for (int v = MsixVectors - 1; v >= 0; v--) begin
      if (scan_pending[v]) pending_vector = MsixVecW'(v);
    end

    room = !event_direct && (|slot_free) && (scan_func_count < MsgCountW'(MsgPerFunc));
    scan_pop = 1'b0;
    alloc_inv = 1'b0;
    alloc_fault = 1'b0;
    alloc_pending = 1'b0;
    scan_vector = pending_vector;
    if (scan_queued && msix_en[scan_q]) begin
      scan_vector = scan_head;
      scan_pop = head_masked || room;
    end else if (pf_inv_ready) begin
      scan_vector = inv_vector;
      alloc_inv = room;
    end else if (pf_fault_ready) begin
      scan_vector = fault_vector;
      alloc_fault = room;
    end else begin
      alloc_pending = room && (scan_pending != '0);
    end
    scan_alloc = (scan_pop && !head_masked) || alloc_inv || alloc_fault || alloc_pending;

    scan_advance = (scan_func_count >= MsgCountW'(MsgPerFunc))
                   || !((scan_queued && msix_en[scan_q]) || pf_inv_ready || pf_fault_ready
                        || (scan_pending != '0));
  end

  // Note every function with work, so the scan jumps to the next one
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      has_work[f] = msix_en[f] && ((queue_count_q[f] != '0)
                    || (deliver[f] && ((pending_q[f] & ~vector_mask[f*MsixVectors+:MsixVectors]) != '0)));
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

  // Count PF events waiting for a slot. The counts saturate at 15, and PF events beyond that
  // merge into one message.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_count_q <= '0;
      fault_count_q <= '0;
    end else if (!msix_en[0]) begin
      inv_count_q <= '0;
      fault_count_q <= '0;
    end else begin
      if (inv_take && !inv_vector_masked && !func_masked[0] && (inv_count_q != '1)) begin
        inv_count_q <= inv_count_q + 1'b1 - PfCountW'(alloc_inv);
      end else begin
        inv_count_q <= inv_count_q - PfCountW'(alloc_inv);
      end
      if (fault_take && !fault_vector_masked && !func_masked[0] && (fault_count_q != '1)) begin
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
        queue_head_q[f] <= '0;
        queue_count_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (!msix_en[f]) begin
          queue_head_q[f] <= '0;
          queue_count_q[f] <= '0;
        end else begin
          if (scan_pop && scan_q == func_t'(f)) queue_head_q[f] <= queue_head_q[f] + 1'b1;
          queue_count_q[f] <= queue_count_q[f]
                              + EventCountW'(event_push && event_i.func == func_t'(f))
                              - EventCountW'(scan_pop && scan_q == func_t'(f));
        end
      end
    end
  end

  // Table reads for new messages

  logic [NumMsg-1:0] fill_wait;
  logic [MsgW-1:0] fill_index;
  logic       fill_start;

  always_comb begin
    fill_index = '0;
    for (int m = NumMsg - 1; m >= 0; m--) begin
      fill_wait[m] = (msg_q[m].state == MS_FILL);
      if (fill_wait[m]) fill_index = MsgW'(m);
    end
  end

  assign fill_valid = |fill_wait;
  assign fill_entry = {msg_q[fill_index].func, msg_q[fill_index].vector};
  assign fill_start = fill_valid && fill_ready;

  // Translation requests

  logic [NumMsg-1:0] xlat_wait;
  logic [MsgW-1:0] xlat_index;
  logic       xlat_load;
  logic       xlat_valid_q;
  logic [MsgW-1:0] xlat_slot_q;
  logic       xlat_take;
  logic [MsgW-1:0] rsp_slot;
  func_t      rsp_func;
  host_addr_t rsp_iova;
  logic       rsp_cancel;
  host_addr_t rsp_addr;
  logic       rsp_retry;
  logic       rsp_fault;
  logic       unused_rsp_bits;

  always_comb begin
    xlat_index = '0;
    for (int m = NumMsg - 1; m >= 0; m--) begin
      xlat_wait[m] = (msg_q[m].state == MS_XLAT) && !func_teardown_i[msg_q[m].func];
      if (xlat_wait[m]) xlat_index = MsgW'(m);
    end
  end

  assign xlat_take = xlat_valid_q && xlat_req_ready_i;
  assign xlat_load = (|xlat_wait) && (!xlat_valid_q || xlat_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_valid_q <= 1'b0;
      xlat_slot_q <= '0;
    end else if (xlat_load) begin
      xlat_valid_q <= 1'b1;
      xlat_slot_q <= xlat_index;
    end else if (xlat_take) begin
      xlat_valid_q <= 1'b0;
    end
  end

  assign xlat_req_valid_o = xlat_valid_q;
  assign xlat_req_o.func = msg_q[xlat_slot_q].func;
  assign xlat_req_o.iova = msg_q[xlat_slot_q].addr;
  assign xlat_req_o.write = 1'b1;
  assign xlat_req_o.id = XlatIdW'(xlat_slot_q);

  assign rsp_slot = MsgW'(xlat_rsp_i.id);
  assign rsp_func = msg_q[rsp_slot].func;
  assign rsp_iova = msg_q[rsp_slot].addr;
  assign rsp_cancel = msg_q[rsp_slot].cancel;
  assign unused_rsp_bits = ^{xlat_rsp_i.id[XlatIdW-1:MsgW], xlat_rsp_i.leaf.va_page,
                             xlat_rsp_i.leaf.read};

  // Place the message address in the translated leaf
  always_comb begin
    unique case (xlat_rsp_i.leaf.size)
      LEAF_4K: rsp_addr = {xlat_rsp_i.leaf.pa_page, rsp_iova[11:0]};
      LEAF_2M: rsp_addr = {xlat_rsp_i.leaf.pa_page[HostAddrW-1:21], rsp_iova[20:0]};
      LEAF_1G: rsp_addr = {xlat_rsp_i.leaf.pa_page[HostAddrW-1:30], rsp_iova[29:0]};
      default: rsp_addr = rsp_iova;
    endcase
    rsp_fault = xlat_rsp_valid_i && !xlat_rsp_i.retry && (xlat_rsp_i.fault != XF_NONE);
    rsp_retry = xlat_rsp_valid_i && !rsp_fault
                && (xlat_rsp_i.retry || (xlat_rsp_i.leaf.epoch != epoch_i[rsp_func]));
  end

  // Message output

  logic [NumMsg-1:0] send_ready;
  logic [NumMsg-1:0] send_stale;
  logic [NumMsg-1:0] send_drop;
  logic [NumMsg-1:0] send_hold;
  logic [MsgW-1:0] send_index;
  logic       hdr_valid_q;
  logic [MsgW-1:0] hdr_slot_q;
  rq_hdr_t    hdr_q;
  logic       hdr_take;
  logic       hdr_load;
  logic       beat_in_ready;
  logic       beat_push;
  beat_t      beat_in;
  beat_t      beat_out;
  logic [BeatFillW-1:0] beat_count;

  // Check translated messages against the current state
  always_comb begin
    send_index = '0;
    for (int m = NumMsg - 1; m >= 0; m--) begin
      send_ready[m] = 1'b0;
      send_stale[m] = 1'b0;
      send_drop[m] = 1'b0;
      send_hold[m] = 1'b0;
      if (msg_q[m].state == MS_READY) begin
        if (!msix_en[msg_q[m].func]) send_drop[m] = 1'b1;
        else if (func_masked[msg_q[m].func] || vector_mask[{msg_q[m].func, msg_q[m].vector}])
          send_hold[m] = 1'b1;
        else if (msg_q[m].epoch != epoch_i[msg_q[m].func]) send_stale[m] = 1'b1;
        else send_ready[m] = 1'b1;
      end
      if (send_ready[m]) send_index = MsgW'(m);
    end
  end

  assign hdr_take = hdr_valid_q && msi_hdr_ready_i;
  assign hdr_load = (|send_ready) && (!hdr_valid_q || hdr_take)
                    && (beat_count <= BeatFillW'(BeatDepth - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      hdr_slot_q <= '0;
      hdr_q <= '0;
    end else if (hdr_load) begin
      hdr_valid_q <= 1'b1;
      hdr_slot_q <= send_index;
      hdr_q.hdr <= mem_hdr(msg_q[send_index].addr, 13'd4, 1'b1, 8'd0);
      hdr_q.func <= msg_q[send_index].func;
      hdr_q.translated <= 1'b1;
      hdr_q.xfunc <= msg_q[send_index].xfunc;
      hdr_q.perm_ok <= msg_q[send_index].perm_ok;
      hdr_q.epoch <= msg_q[send_index].epoch;
      hdr_q.beats <= BeatCountW'(1);
    end else if (hdr_take) begin
      hdr_valid_q <= 1'b0;
    end
  end

  assign msi_hdr_valid_o = hdr_valid_q;
  assign msi_hdr_o = hdr_q;

  // Queue the payload of each message that passed the gate
  assign beat_push = hdr_take && !msi_drop_i;
  assign beat_in.data = msg_q[hdr_slot_q].data;
  assign beat_in.lane = msg_q[hdr_slot_q].addr[5:2];

  bsp_fifo #(
    .Width($bits(beat_t)),
    .Depth(BeatDepth)
  ) u_beats (
    .clk_i,
    .rst_ni,
    .clear_i    (1'b0),
    .in_valid_i (beat_push),
    .in_ready_o (beat_in_ready),
    .in_data_i  (beat_in),
    .out_valid_o(msi_data_valid_o),
    .out_ready_i(msi_data_ready_i),
    .out_data_o (beat_out),
    .count_o    (beat_count)
  );

  always_comb begin
    msi_data_o.data = {NumLane{beat_out.data}};
    msi_data_o.dw_en = '0;
    msi_data_o.dw_en[beat_out.lane] = 1'b1;
    msi_data_o.last = 1'b1;
  end

  // Slot state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMsg; m++) msg_q[m] <= '0;
    end else begin
      for (int m = 0; m < NumMsg; m++) begin
        unique case (msg_q[m].state)
          MS_FILL: begin
            if (func_teardown_i[msg_q[m].func]) msg_q[m].state <= MS_FREE;
            else if (fill_start && fill_index == MsgW'(m)) msg_q[m].state <= MS_READ;
          end
          MS_READ: begin
            msg_q[m].state <= MS_XLAT;
            msg_q[m].addr <= fill_addr;
            msg_q[m].data <= fill_data;
          end
          MS_XLAT: begin
            if (func_teardown_i[msg_q[m].func]) msg_q[m].state <= MS_FREE;
            else if (xlat_load && xlat_index == MsgW'(m)) msg_q[m].state <= MS_XOUT;
          end
          MS_XOUT: begin
            if (func_teardown_i[msg_q[m].func]) msg_q[m].cancel <= 1'b1;
            if (xlat_take) msg_q[m].state <= MS_XWAIT;
          end
          MS_XWAIT: begin
            if (func_teardown_i[msg_q[m].func]) msg_q[m].cancel <= 1'b1;
            if (xlat_rsp_valid_i && rsp_slot == MsgW'(m)) begin
              if (msg_q[m].cancel || func_teardown_i[msg_q[m].func] || rsp_fault) begin
                msg_q[m].state <= MS_FREE;
              end else if (rsp_retry) begin
                msg_q[m].state <= MS_XLAT;
              end else begin
                msg_q[m].state <= MS_READY;
                msg_q[m].addr <= rsp_addr;
                msg_q[m].xfunc <= xlat_rsp_i.leaf.func;
                msg_q[m].perm_ok <= xlat_rsp_i.leaf.write;
                msg_q[m].epoch <= xlat_rsp_i.leaf.epoch;
              end
            end
          end
          MS_READY: begin
            if (send_drop[m] || send_hold[m]) msg_q[m].state <= MS_FREE;
            else if (send_stale[m]) msg_q[m].state <= MS_XLAT;
            else if (hdr_load && send_index == MsgW'(m)) msg_q[m].state <= MS_SEND;
          end
          MS_SEND: begin
            if (hdr_take) msg_q[m].state <= MS_FREE;
          end
          default: begin
            msg_q[m].cancel <= 1'b0;
            if (free_index == MsgW'(m) && event_direct) begin
              msg_q[m].state <= MS_FILL;
              msg_q[m].func <= event_i.func;
              msg_q[m].vector <= event_i.vector;
            end else if (free_index == MsgW'(m) && scan_alloc) begin
              msg_q[m].state <= MS_FILL;
              msg_q[m].func <= scan_q;
              msg_q[m].vector <= scan_vector;
            end
          end
        endcase
      end
    end
  end

  // Pending bits

  logic [NumFunc-1:0][MsixVectors-1:0] pending_set;
  logic [NumFunc-1:0][MsixVectors-1:0] pending_clear;

  always_comb begin
    pending_set = '0;
    pending_clear = '0;

    // Hold back events on masked vectors
    if (event_take && msix_en[event_i.func] && event_masked) begin
      pending_set[event_i.func][event_i.vector] = 1'b1;
    end
    if (inv_take && (func_masked[0] || inv_vector_masked)) pending_set[0][inv_vector] = 1'b1;
    if (fault_take && (func_masked[0] || fault_vector_masked)) begin
      pending_set[0][fault_vector] = 1'b1;
    end

    // Return queued events and formed messages of masked vectors
    if (scan_pop && head_masked) pending_set[scan_q][scan_head] = 1'b1;
    for (int m = 0; m < NumMsg; m++) begin
      if (send_hold[m]) pending_set[msg_q[m].func][msg_q[m].vector] = 1'b1;
    end

    if (alloc_pending) pending_clear[scan_q][pending_vector] = 1'b1;
  end

  // Clear a pending bit only for its own message, a new set wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (func_scrub_i[f]) pending_q[f] <= '0;
        else pending_q[f] <= (pending_q[f] & ~pending_clear[f]) | pending_set[f];
      end
    end
  end

  // Holdings and faults

  always_comb begin
    old_busy_o = '0;
    for (int m = 0; m < NumMsg; m++) begin
      if ((msg_q[m].state == MS_READY || msg_q[m].state == MS_SEND)
          && msg_q[m].epoch != epoch_i[msg_q[m].func]) begin
        old_busy_o[msg_q[m].func] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o <= 1'b0;
      fault_o <= '0;
    end else begin
      fault_valid_o <= rsp_fault && !rsp_cancel && !func_teardown_i[rsp_func];
      if (rsp_fault) begin
        fault_o.func <= rsp_func;
        fault_o.qnum <= '0;
        fault_o.kind <= FK_MSIX_XLAT;
        fault_o.addr <= rsp_iova;
      end
    end
  end

  // Checks

`ifndef SYNTHESIS
  logic [NumFunc-1:0][MsgCountW-1:0] func_count;
  logic over_cap;

  always_comb begin
    func_count = '0;
    over_cap = 1'b0;
    for (int m = 0; m < NumMsg; m++) begin
      if (msg_q[m].state != MS_FREE) func_count[msg_q[m].func] += 1'b1;
    end
    for (int f = 0; f < NumFunc; f++) begin
      if (func_count[f] > MsgCountW'(MsgPerFunc)) over_cap = 1'b1;
    end
  end

  // Track the queues and the pending bit consumed last cycle
  logic queue_over;
  logic pending_masked;
  logic consumed_q;
  func_t consumed_func_q;
  vector_t consumed_vector_q;

  always_comb begin
    queue_over = 1'b0;
    for (int f = 0; f < NumFunc; f++) begin
      if (queue_count_q[f] > EventCountW'(EventDepth)) queue_over = 1'b1;
    end
  end

  assign pending_masked = vector_mask[{scan_q, pending_vector}];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_q <= 1'b0;
      consumed_func_q <= '0;
      consumed_vector_q <= '0;
    end else begin
      consumed_q <= alloc_pending && !pending_set[scan_q][pending_vector];
      consumed_func_q <= scan_q;
      consumed_vector_q <= pending_vector;
    end
  end

  `BSP_ASSERT(MsixPerFuncBound, !over_cap)
  `BSP_ASSERT_STABLE(MsixXlatStable, xlat_req_valid_o, xlat_req_ready_i, xlat_req_o)
  `BSP_ASSERT_STABLE(MsixHdrStable, msi_hdr_valid_o, msi_hdr_ready_i, msi_hdr_o)
  `BSP_ASSERT_STABLE(MsixDataStable, msi_data_valid_o, msi_data_ready_i, msi_data_o)
  `BSP_ASSERT(MsixDropWithReady, msi_drop_i |-> msi_hdr_valid_o && msi_hdr_ready_i)
  `BSP_ASSERT(MsixBeatRoom, beat_push |-> beat_in_ready)
  `BSP_ASSERT(MsixRspExpected, xlat_rsp_valid_i |-> msg_q[rsp_slot].state == MS_XWAIT)
  `BSP_ASSERT(MsixOneAlloc, !(event_direct && scan_alloc))
  `BSP_ASSERT(MsixAllocFree, (event_direct || scan_alloc) |-> slot_free[free_index])
  `BSP_ASSERT(MsixQueueBound, !queue_over)
  `BSP_ASSERT(MsixPendingDeliverable, alloc_pending |-> deliver[scan_q] && !pending_masked)
  `BSP_ASSERT(MsixPendingWasSet, alloc_pending |-> pending_q[scan_q][pending_vector])
  `BSP_ASSERT(MsixPendingOneMessage, consumed_q |-> !pending_q[consumed_func_q][consumed_vector_q])
  `BSP_ASSERT(MsixSendDeliverable, hdr_load |-> deliver[msg_q[send_index].func])
  `BSP_COVER(MsixCoverUnmaskSend, alloc_pending)
  `BSP_COVER(MsixCoverQueued, event_push)
  `BSP_COVER(MsixCoverHeadMasked, scan_pop && head_masked)
`endif

endmodule
