// MSI-X message slots

`include "bsp_assert.svh"

module bsp_msix_msg
  import bsp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Function state
    input func_mask_t                           func_teardown_i,
    input func_mask_t                           epoch_i,
    input func_mask_t                           msix_en_i,
    input func_mask_t                           func_masked_i,
    input func_mask_t                           func_scrub_i,

    // Vector mask writes
    input logic                      mask_write_i,
    input logic [FuncW+MsixVecW-1:0] mask_entry_i,
    input logic                      mask_value_i,

    // New messages
    input  logic                       event_load_i,
    input  func_t                      event_next_func_i,
    input  logic                       event_direct_i,
    input  msix_event_t                event_i,
    input  logic                       scan_alloc_i,
    input  func_t                      scan_func_i,
    input  func_t                      scan_next_func_i,
    input  logic        [MsixVecW-1:0] scan_vector_i,
    output logic                       slot_free_o,
    output logic                       event_func_room_o,
    output logic                       scan_func_room_o,

    // Table reads
    output logic                            fill_valid_o,
    output logic       [FuncW+MsixVecW-1:0] fill_entry_o,
    input  logic                            fill_ready_i,
    input  host_addr_t                      fill_addr_i,
    input  logic       [              31:0] fill_data_i,

    // Translation of message addresses
    output logic      xlat_req_valid_o,
    input  logic      xlat_req_ready_i,
    output xlat_req_t xlat_req_o,
    input  logic      xlat_rsp_valid_i,
    input  xlat_rsp_t xlat_rsp_i,

    // Messages to RQ
    output logic     msi_hdr_valid_o,
    input  logic     msi_hdr_ready_i,
    output rq_hdr_t  msi_hdr_o,
    input  logic     msi_drop_i,
    output logic     msi_data_valid_o,
    input  logic     msi_data_ready_i,
    output rq_beat_t msi_data_o,

    // Message held back by a mask, to set its pending bit
    output logic                hold_valid_o,
    output func_t               hold_func_o,
    output logic [MsixVecW-1:0] hold_vector_o,

    // Holdings and faults
    output func_mask_t old_busy_o,
    output logic       fault_valid_o,
    output fault_t     fault_o
);

  localparam int unsigned NumMsg = 16;
  localparam int unsigned MsgW = $clog2(NumMsg);
  localparam int unsigned MsgPerFunc = 4;
  localparam int unsigned MsgCountW = $clog2(NumMsg + 1);
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatFillW = $clog2(BeatDepth + 1);

  typedef logic [MsixVecW-1:0] vector_t;
  typedef logic [HostAddrW-1:PageShift] page_t;

  typedef enum logic [3:0] {
    MS_FREE,
    MS_FILL,
    MS_FOUT,
    MS_READ,
    MS_XLAT,
    MS_XOUT,
    MS_XWAIT,
    MS_READY,
    MS_SEND
  } msg_state_e;

  typedef struct packed {
    msg_state_e  state;
    func_t       func;
    vector_t     vector;
    host_addr_t  iova;
    page_t       pa_page;
    logic [31:0] data;
    func_t       xfunc;
    logic        perm_ok;
    logic        epoch;
    logic        cancel;
    logic        masked;
  } msg_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  lane;
  } beat_t;

  msg_t                 msg_q            [NumMsg];
  logic [   NumMsg-1:0] slot_free;
  logic [   NumMsg-1:0] slot_teardown;
  logic [   NumMsg-1:0] slot_enabled;
  logic [   NumMsg-1:0] slot_func_masked;
  logic [   NumMsg-1:0] slot_epoch;
  logic [   NumMsg-1:0] slot_scrub;
  logic [   NumMsg-1:0] alloc_slot;
  logic [   NumMsg-1:0] event_match_q;
  logic [   NumMsg-1:0] scan_match_q;
  logic [MsgCountW-1:0] event_func_count;
  logic [MsgCountW-1:0] scan_func_count;

  // Look up the function state of each slot
  always_comb begin
    for (int m = 0; m < NumMsg; m++) begin
      slot_teardown[m] = func_teardown_i[msg_q[m].func];
      slot_enabled[m] = msix_en_i[msg_q[m].func];
      slot_func_masked[m] = func_masked_i[msg_q[m].func];
      slot_epoch[m] = epoch_i[msg_q[m].func];
      slot_scrub[m] = func_scrub_i[msg_q[m].func];
    end
  end

  // Find the lowest free slot and count the slots of the two candidate functions
  always_comb begin
    logic lower_free;
    event_func_count = '0;
    scan_func_count = '0;
    lower_free = 1'b0;
    for (int m = 0; m < NumMsg; m++) begin
      slot_free[m] = (msg_q[m].state == MS_FREE);
      alloc_slot[m] = slot_free[m] && !lower_free;
      lower_free = lower_free || slot_free[m];
      if (!slot_free[m] && event_match_q[m]) event_func_count += 1'b1;
      if (!slot_free[m] && scan_match_q[m]) scan_func_count += 1'b1;
    end
  end

  // Mark the slots of the two candidate functions a cycle ahead, from the function each slot
  // will hold and the next event and scan functions. This keeps the slot compares off the paths
  // from the candidates to a new message.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_match_q <= '0;
      scan_match_q  <= '0;
    end else begin
      for (int m = 0; m < NumMsg; m++) begin
        func_t event_func;
        event_func = event_load_i ? event_next_func_i : event_i.func;
        if (alloc_slot[m] && event_direct_i) begin
          event_match_q[m] <= (event_i.func == event_func);
          scan_match_q[m]  <= (event_i.func == scan_next_func_i);
        end else if (alloc_slot[m] && scan_alloc_i) begin
          event_match_q[m] <= (scan_func_i == event_func);
          scan_match_q[m]  <= (scan_func_i == scan_next_func_i);
        end else begin
          event_match_q[m] <= (msg_q[m].func == event_func);
          scan_match_q[m]  <= (msg_q[m].func == scan_next_func_i);
        end
      end
    end
  end

  assign slot_free_o = |slot_free;
  assign event_func_room_o = event_func_count < MsgCountW'(MsgPerFunc);
  assign scan_func_room_o = scan_func_count < MsgCountW'(MsgPerFunc);

  // Table reads for new messages, offered from a register
  logic [        NumMsg-1:0] fill_wait;
  logic [          MsgW-1:0] fill_index;
  logic                      fill_load;
  logic                      fill_start;
  logic                      fill_valid_q;
  logic [          MsgW-1:0] fill_slot_q;
  logic [FuncW+MsixVecW-1:0] fill_entry_q;

  always_comb begin
    fill_index = '0;
    for (int m = NumMsg - 1; m >= 0; m--) begin
      fill_wait[m] = (msg_q[m].state == MS_FILL) && !slot_teardown[m];
      if (fill_wait[m]) fill_index = MsgW'(m);
    end
  end

  assign fill_start = fill_valid_q && fill_ready_i;
  assign fill_load  = (|fill_wait) && (!fill_valid_q || fill_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_slot_q  <= '0;
      fill_entry_q <= '0;
    end else if (fill_load) begin
      fill_valid_q <= 1'b1;
      fill_slot_q  <= fill_index;
      fill_entry_q <= {msg_q[fill_index].func, msg_q[fill_index].vector};
    end else if (fill_start) begin
      fill_valid_q <= 1'b0;
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_entry_o = fill_entry_q;

  // Translation requests
  logic       [NumMsg-1:0] xlat_wait;
  logic       [  MsgW-1:0] xlat_index;
  logic                    xlat_load;
  logic                    xlat_valid_q;
  logic       [  MsgW-1:0] xlat_slot_q;
  logic                    xlat_take;
  logic       [  MsgW-1:0] rsp_slot;
  func_t                   rsp_func;
  host_addr_t              rsp_iova;
  logic                    rsp_cancel;
  page_t                   rsp_page;
  logic                    rsp_retry;
  logic                    rsp_fault;
  logic                    unused_rsp_bits;

  always_comb begin
    xlat_index = '0;
    for (int m = NumMsg - 1; m >= 0; m--) begin
      xlat_wait[m] = (msg_q[m].state == MS_XLAT) && !slot_teardown[m] && !msg_q[m].cancel;
      if (xlat_wait[m]) xlat_index = MsgW'(m);
    end
  end

  assign xlat_take = xlat_valid_q && xlat_req_ready_i;
  assign xlat_load = (|xlat_wait) && (!xlat_valid_q || xlat_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_valid_q <= 1'b0;
      xlat_slot_q  <= '0;
    end else if (xlat_load) begin
      xlat_valid_q <= 1'b1;
      xlat_slot_q  <= xlat_index;
    end else if (xlat_take) begin
      xlat_valid_q <= 1'b0;
    end
  end

  assign xlat_req_valid_o = xlat_valid_q;
  assign xlat_req_o.func = msg_q[xlat_slot_q].func;
  assign xlat_req_o.qnum = '0;
  assign xlat_req_o.iova = msg_q[xlat_slot_q].iova;
  assign xlat_req_o.write = 1'b1;
  assign xlat_req_o.id = XlatIdW'(xlat_slot_q);

  assign rsp_slot = MsgW'(xlat_rsp_i.id);
  assign rsp_func = msg_q[rsp_slot].func;
  assign rsp_iova = msg_q[rsp_slot].iova;
  assign rsp_cancel = msg_q[rsp_slot].cancel;
  assign unused_rsp_bits = ^{xlat_rsp_i.id[XlatIdW-1:MsgW], xlat_rsp_i.leaf.va_page,
                             xlat_rsp_i.leaf.read};

  // Place the message page in the translated leaf
  always_comb begin
    unique case (xlat_rsp_i.leaf.size)
      LEAF_4K: rsp_page = xlat_rsp_i.leaf.pa_page;
      LEAF_2M: rsp_page = {xlat_rsp_i.leaf.pa_page[HostAddrW-1:21], rsp_iova[20:PageShift]};
      LEAF_1G: rsp_page = {xlat_rsp_i.leaf.pa_page[HostAddrW-1:30], rsp_iova[29:PageShift]};
      default: rsp_page = rsp_iova[HostAddrW-1:PageShift];
    endcase
    rsp_fault = xlat_rsp_valid_i && !xlat_rsp_i.retry && (xlat_rsp_i.fault != XF_NONE);
    rsp_retry = xlat_rsp_valid_i && !rsp_fault
                && (xlat_rsp_i.retry || (xlat_rsp_i.leaf.epoch != epoch_i[rsp_func]));
  end

  // Message output
  logic    [   NumMsg-1:0] send_ready;
  logic    [   NumMsg-1:0] send_stale;
  logic    [   NumMsg-1:0] send_drop;
  logic    [   NumMsg-1:0] send_hold;
  logic    [     MsgW-1:0] send_index;
  logic    [     MsgW-1:0] hold_index;
  logic                    hdr_valid_q;
  logic    [     MsgW-1:0] hdr_slot_q;
  rq_hdr_t                 hdr_q;
  logic                    hdr_take;
  logic                    hdr_load;
  logic                    beat_in_ready;
  logic                    beat_push;
  beat_t                   beat_in;
  beat_t                   beat_out;
  logic    [BeatFillW-1:0] beat_count;
  host_addr_t              send_addr;

  // Check translated messages against the current state
  always_comb begin
    send_index = '0;
    hold_index = '0;
    for (int m = NumMsg - 1; m >= 0; m--) begin
      send_ready[m] = 1'b0;
      send_stale[m] = 1'b0;
      send_drop[m]  = 1'b0;
      send_hold[m]  = 1'b0;
      if (msg_q[m].state == MS_READY) begin
        if (!slot_enabled[m]) send_drop[m] = 1'b1;
        else if (slot_func_masked[m] || msg_q[m].masked) send_hold[m] = 1'b1;
        else if (msg_q[m].epoch != slot_epoch[m]) send_stale[m] = 1'b1;
        else send_ready[m] = 1'b1;
      end
      if (send_ready[m]) send_index = MsgW'(m);
      if (send_hold[m]) hold_index = MsgW'(m);
    end
  end

  // Join the translated page to the page offset, which translation keeps
  assign send_addr = {msg_q[send_index].pa_page, msg_q[send_index].iova[PageShift-1:0]};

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
      hdr_q.hdr <= mem_hdr(send_addr, 13'd4, 1'b1, 8'd0);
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

  // Queue the payload of each message that passed the gate, in the lane of its page offset
  assign beat_push = hdr_take && !msi_drop_i;
  assign beat_in.data = msg_q[hdr_slot_q].data;
  assign beat_in.lane = msg_q[hdr_slot_q].iova[5:2];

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

  // Step each slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMsg; m++) msg_q[m] <= '0;
    end else begin
      for (int m = 0; m < NumMsg; m++) begin
        // Follow the vector mask of the message. A scrub masks every vector.
        if (mask_write_i && mask_entry_i == {msg_q[m].func, msg_q[m].vector}) begin
          msg_q[m].masked <= mask_value_i;
        end
        if (slot_scrub[m]) msg_q[m].masked <= 1'b1;

        unique case (msg_q[m].state)
          MS_FILL: begin
            if (slot_teardown[m]) msg_q[m].state <= MS_FREE;
            else if (fill_load && fill_index == MsgW'(m)) msg_q[m].state <= MS_FOUT;
          end
          // Let a slot in teardown finish its table read, then free it in MS_XLAT
          MS_FOUT: begin
            if (slot_teardown[m]) msg_q[m].cancel <= 1'b1;
            if (fill_start && fill_slot_q == MsgW'(m)) msg_q[m].state <= MS_READ;
          end
          MS_READ: begin
            if (slot_teardown[m]) msg_q[m].cancel <= 1'b1;
            msg_q[m].state <= MS_XLAT;
            msg_q[m].iova  <= fill_addr_i;
            msg_q[m].data  <= fill_data_i;
          end
          MS_XLAT: begin
            if (slot_teardown[m] || msg_q[m].cancel) msg_q[m].state <= MS_FREE;
            else if (xlat_load && xlat_index == MsgW'(m)) msg_q[m].state <= MS_XOUT;
          end
          MS_XOUT: begin
            if (slot_teardown[m]) msg_q[m].cancel <= 1'b1;
            if (xlat_take) msg_q[m].state <= MS_XWAIT;
          end
          MS_XWAIT: begin
            if (slot_teardown[m]) msg_q[m].cancel <= 1'b1;
            if (xlat_rsp_valid_i && rsp_slot == MsgW'(m)) begin
              if (msg_q[m].cancel || slot_teardown[m] || rsp_fault) begin
                msg_q[m].state <= MS_FREE;
              end else if (rsp_retry) begin
                msg_q[m].state <= MS_XLAT;
              end else begin
                msg_q[m].state <= MS_READY;
                msg_q[m].pa_page <= rsp_page;
                msg_q[m].xfunc <= xlat_rsp_i.leaf.func;
                msg_q[m].perm_ok <= xlat_rsp_i.leaf.write;
                msg_q[m].epoch <= xlat_rsp_i.leaf.epoch;
              end
            end
          end
          MS_READY: begin
            if (send_drop[m]) msg_q[m].state <= MS_FREE;
            else if (send_hold[m]) begin
              if (hold_index == MsgW'(m)) msg_q[m].state <= MS_FREE;
            end else if (send_stale[m]) msg_q[m].state <= MS_XLAT;
            else if (hdr_load && send_index == MsgW'(m)) msg_q[m].state <= MS_SEND;
          end
          MS_SEND: begin
            if (hdr_take) msg_q[m].state <= MS_FREE;
          end
          // A new message is never masked, except by a mask write in the same cycle
          default: begin
            msg_q[m].cancel <= 1'b0;
            if (alloc_slot[m] && event_direct_i) begin
              msg_q[m].state  <= MS_FILL;
              msg_q[m].func   <= event_i.func;
              msg_q[m].vector <= event_i.vector;
              msg_q[m].masked <= mask_write_i && mask_value_i
                                 && mask_entry_i == {event_i.func, event_i.vector};
            end else if (alloc_slot[m] && scan_alloc_i) begin
              msg_q[m].state  <= MS_FILL;
              msg_q[m].func   <= scan_func_i;
              msg_q[m].vector <= scan_vector_i;
              msg_q[m].masked <= mask_write_i && mask_value_i
                                 && mask_entry_i == {scan_func_i, scan_vector_i};
            end
          end
        endcase
      end
    end
  end

  // Return one formed message of a masked vector a cycle to its pending bit. The hold is
  // registered, so a scrub in the cycle the slot frees drops it, as a scrub beats a set.
  logic    hold_valid_q;
  func_t   hold_func_q;
  vector_t hold_vector_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      hold_func_q   <= '0;
      hold_vector_q <= '0;
    end else begin
      hold_valid_q <= (|send_hold) && !slot_scrub[hold_index];
      if (|send_hold) begin
        hold_func_q   <= msg_q[hold_index].func;
        hold_vector_q <= msg_q[hold_index].vector;
      end
    end
  end

  assign hold_valid_o  = hold_valid_q;
  assign hold_func_o   = hold_func_q;
  assign hold_vector_o = hold_vector_q;

  // Report holdings and faults
  always_comb begin
    old_busy_o = '0;
    for (int f = 0; f < NumFunc; f++) begin
      for (int m = 0; m < NumMsg; m++) begin
        if ((msg_q[m].state == MS_READY || msg_q[m].state == MS_SEND)
            && msg_q[m].epoch != slot_epoch[m] && msg_q[m].func == func_t'(f)) begin
          old_busy_o[f] = 1'b1;
        end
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

`ifndef SYNTHESIS
  logic [NumFunc-1:0][MsgCountW-1:0] func_count;
  logic over_cap;
  host_addr_t entry_iova[NumMsg];
  logic [NumMsg-1:0] entry_iova_kept;

  // Record the entry address of each message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMsg; m++) entry_iova[m] <= '0;
    end else begin
      for (int m = 0; m < NumMsg; m++) begin
        if (msg_q[m].state == MS_READ) entry_iova[m] <= fill_addr_i;
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NumMsg; m++) begin
      entry_iova_kept[m] = (msg_q[m].state inside {MS_FREE, MS_FILL, MS_FOUT, MS_READ})
                           || msg_q[m].iova == entry_iova[m];
    end
  end

  always_comb begin
    func_count = '0;
    over_cap   = 1'b0;
    for (int m = 0; m < NumMsg; m++) begin
      if (msg_q[m].state != MS_FREE) func_count[msg_q[m].func] += 1'b1;
    end
    for (int f = 0; f < NumFunc; f++) begin
      if (func_count[f] > MsgCountW'(MsgPerFunc)) over_cap = 1'b1;
    end
  end

  `BSP_ASSERT(MsixPerFuncBound, !over_cap)
  `BSP_ASSERT(MsixEventFuncCount, event_func_count == func_count[event_i.func])
  `BSP_ASSERT(MsixScanFuncCount, scan_func_count == func_count[scan_func_i])
  `BSP_ASSERT_STABLE(MsixXlatStable, xlat_req_valid_o, xlat_req_ready_i, xlat_req_o)
  `BSP_ASSERT_STABLE(MsixHdrStable, msi_hdr_valid_o, msi_hdr_ready_i, msi_hdr_o)
  `BSP_ASSERT_STABLE(MsixDataStable, msi_data_valid_o, msi_data_ready_i, msi_data_o)
  `BSP_ASSERT(MsixDropWithReady, msi_drop_i |-> msi_hdr_valid_o && msi_hdr_ready_i)
  `BSP_ASSERT(MsixBeatRoom, beat_push |-> beat_in_ready)
  `BSP_ASSERT(MsixIovaKept, &entry_iova_kept)
  `BSP_ASSERT(MsixXlatEntryIova, xlat_req_valid_o |-> xlat_req_o.iova == entry_iova[xlat_slot_q])
  `BSP_ASSERT(MsixFaultEntryIova, rsp_fault |-> rsp_iova == entry_iova[rsp_slot])
  `BSP_ASSERT(MsixRspExpected, xlat_rsp_valid_i |-> msg_q[rsp_slot].state == MS_XWAIT)
  `BSP_ASSERT(MsixFillOffered, fill_valid_q |-> msg_q[fill_slot_q].state == MS_FOUT)
  `BSP_ASSERT(MsixOneAlloc, !(event_direct_i && scan_alloc_i))
  `BSP_ASSERT(MsixAllocFree, (event_direct_i || scan_alloc_i) |-> slot_free != '0)
  `BSP_ASSERT(
      MsixSendDeliverable,
      hdr_load |-> msix_en_i[msg_q[send_index].func] && !func_masked_i[msg_q[send_index].func])
`endif

endmodule
