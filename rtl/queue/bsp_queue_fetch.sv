// Descriptor fetch and intake

`include "bsp_assert.svh"

module bsp_queue_fetch
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Function state
    input func_mask_t                func_bme_i,
    input func_mask_t                func_teardown_i,
    input func_mask_t                epoch_i,
    input logic       [NumQueue-1:0] halted_i,

    // Queue engine
    input  logic                                     fetch_op_valid_i,
    input  fetch_op_t                                fetch_op_i,
    output func_mask_t                               fetch_room_o,
    output logic       [NumFunc-1:0][DescCountW-1:0] fetch_cap_o,
    output logic                                     link_valid_o,
    input  logic                                     link_ready_i,
    output link_op_t                                 link_o,
    input  logic                                     link_done_i,
    output logic                                     chain_valid_o,
    output slot_t                                    chain_prev_o,
    output slot_t                                    chain_next_o,

    // Slot pool
    input  logic         [NumFunc-1:0][DescCountW-1:0] slot_avail_i,
    output logic                                       reserve_valid_o,
    output quota_event_t                               reserve_o,
    output logic                                       unreserve_valid_o,
    output quota_event_t                               unreserve_o,
    input  logic                                       alloc_valid_i,
    input  slot_t                                      alloc_slot_i,
    output logic                                       alloc_take_o,

    // Translation
    output logic      xreq_valid_o,
    input  logic      xreq_ready_i,
    output xlat_req_t xreq_o,
    input  logic      xrsp_valid_i,
    input  xlat_rsp_t xrsp_i,

    // Fetch requests and data
    output logic       fetch_valid_o,
    input  logic       fetch_ready_i,
    output fetch_req_t fetch_o,
    input  logic       fetch_cpl_valid_i,
    input  fetch_cpl_t fetch_cpl_i,

    // Descriptors written into slots
    output logic        slot_write_valid_o,
    output slot_write_t slot_write_o,
    output logic        append_valid_o,
    output ctx_t        append_ctx_o,
    output slot_t       append_slot_o,

    // Status
    output logic       fault_valid_o,
    output fault_t     fault_o,
    output func_mask_t busy_o,
    output func_mask_t old_busy_o
);

  typedef enum logic [2:0] {
    L_IDLE,
    L_ADDR,
    L_XLAT,
    L_XWAIT,
    L_READY,
    L_DONE
  } lookup_state_e;

  typedef enum logic [1:0] {
    F_IDLE,
    F_SEND,
    F_FLIGHT,
    F_DONE
  } fetch_state_e;

  typedef enum logic [2:0] {
    I_IDLE,
    I_READ,
    I_PROC,
    I_MARK,
    I_DROP,
    I_LINK,
    I_LWAIT
  } intake_state_e;

  // Lookup entries: entry f belongs to function f, and the shared ones follow
  localparam int unsigned LookShared = NumFetchTag / 2;
  localparam int unsigned NumLook = NumFunc + LookShared;
  localparam int unsigned LookIdW = $clog2(NumLook);
  localparam int unsigned SharedIdW = $clog2(LookShared);

  typedef logic [FetchIdW-1:0] fetch_id_t;
  typedef logic [LookIdW-1:0] look_id_t;

  // Ring lookups
  lookup_state_e [NumLook-1:0] look_state_q;
  func_t [LookShared-1:0] shared_func_q;
  queue_t [NumLook-1:0] look_queue_q;
  ring_index_t [NumLook-1:0] look_index_q;
  logic [NumLook-1:0][DescCountW-1:0] look_count_q;
  logic [NumLook-1:0][63:0] look_iova_q;
  logic [NumLook-1:0][HostAddrW-1:PageShift] look_page_q;
  leaf_size_e [NumLook-1:0] look_size_q;
  logic [NumLook-1:0] look_epoch_q;
  func_t [NumLook-1:0] look_xfunc_q;
  status_e [NumLook-1:0] look_status_q;
  func_t [NumLook-1:0] look_func;
  logic [NumLook-1:0] look_teardown, look_bme, look_epoch_now;
  logic [LookShared-1:0] shared_free_vec;
  logic shared_free_any;
  logic [SharedIdW-1:0] shared_free_id;
  look_id_t op_id;
  logic [NumFunc-1:0][FetchCountW-1:0] outstanding_q;

  // Fetch table
  fetch_state_e [NumFetchTag-1:0] state_q;
  func_t [NumFetchTag-1:0] func_q;
  qid_t [NumFetchTag-1:0] qid_q;
  ring_index_t [NumFetchTag-1:0] index_q;
  logic [NumFetchTag-1:0][DescCountW-1:0] count_q;
  logic [NumFetchTag-1:0][63:8] iova_q;
  logic [NumFetchTag-1:0][63:0] pa_q;
  logic [NumFetchTag-1:0] epoch_q;
  func_t [NumFetchTag-1:0] xfunc_q;
  status_e [NumFetchTag-1:0] status_q;

  // Address pipeline
  logic addr_valid_q;
  look_id_t addr_id_q;
  logic [24:0] addr_low_q;
  logic [31:0] addr_high_q;
  logic [63:0] addr_iova;

  // Lookup pickers
  logic [NumLook-1:0] xlat_vec, ready_vec, look_done_vec, stale_vec, gate_vec;
  logic xlat_any, ready_any, look_done_any;
  look_id_t xlat_id, ready_id, look_done_id;
  look_id_t xlat_ptr_q, ready_ptr_q, look_done_ptr_q;
  func_t ready_func;
  logic xreq_valid_q;
  xlat_req_t xreq_q;
  logic xreq_load, take_entry;

  // Fetch pickers
  logic [NumFetchTag-1:0] idle_vec, send_vec, done_vec;
  logic idle_any, send_any, done_any;
  fetch_id_t idle_id, send_id, done_id;
  logic fetch_valid_q;
  fetch_req_t fetch_q;
  logic send_load, send_fail;

  // Translation result
  look_id_t rsp_id;
  logic [63:0] ready_pa;

  // Landing buffer
  logic [LandRowW-1:0] land_wr_row, land_rd_row;
  logic land_wr_even, land_wr_odd, land_rd_en;
  logic [255:0] land_even_rdata, land_odd_rdata;
  logic [1:0] cpl_row;
  fetch_id_t cpl_id;

  // Intake
  intake_state_e intake_q;
  logic cur_look_q, prefer_look_q;
  fetch_id_t cur_id_q;
  look_id_t cur_look_id_q;
  func_t cur_func_q;
  qid_t cur_qid_q;
  ring_index_t cur_base_q;
  logic [DescCountW-1:0] cur_count_q;
  status_e cur_status_q;
  logic [DescCountW-1:0] cur_j_q;
  logic cur_odd_q;
  logic discard_rest_q, stop_q;
  slot_t first_slot_q, last_slot_q;
  ring_index_t cur_index;
  logic pick_any, pick_look;
  func_t pick_func;
  qid_t pick_qid;
  status_e pick_status;
  // The last descriptor word is reserved and not checked
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic desc_bad, desc_zero, desc_keep;
  logic [63:0] desc_addr;
  logic intake_free;
  dev_off_t dev_off;

  // Find the lowest entry in a fetch table state
  function automatic fetch_id_t lowest(logic [NumFetchTag-1:0] vec);
    fetch_id_t result;
    result = '0;
    for (int i = NumFetchTag - 1; i >= 0; i--) begin
      if (vec[i]) result = fetch_id_t'(i);
    end
    return result;
  endfunction

  // Give each lookup entry its function and that function's state
  always_comb begin
    for (int f = 0; f < NumFunc; f++) look_func[f] = func_t'(f);
    for (int s = 0; s < LookShared; s++) look_func[NumFunc+s] = shared_func_q[s];
    for (int e = 0; e < NumLook; e++) begin
      look_teardown[e] = func_teardown_i[look_func[e]];
      look_bme[e] = func_bme_i[look_func[e]];
      look_epoch_now[e] = epoch_i[look_func[e]];
    end
  end

  // Sort the lookups. A translated lookup is checked again before it takes a fetch entry, and one
  // that holds an old epoch is looked up again, so the barrier never waits for a free entry.
  always_comb begin
    for (int e = 0; e < NumLook; e++) begin
      xlat_vec[e] = look_state_q[e] == L_XLAT && !look_teardown[e];
      gate_vec[e] = look_state_q[e] == L_READY && (look_teardown[e] || !look_bme[e]);
      stale_vec[e] = look_state_q[e] == L_READY && look_epoch_q[e] != look_epoch_now[e];
      ready_vec[e] = look_state_q[e] == L_READY && !gate_vec[e] && !stale_vec[e];
      look_done_vec[e] = look_state_q[e] == L_DONE;
    end
  end

  // Place a new fetch in its function's own entry, or else in the lowest free shared one
  always_comb begin
    shared_free_id = '0;
    for (int s = LookShared - 1; s >= 0; s--) begin
      shared_free_vec[s] = look_state_q[NumFunc+s] == L_IDLE;
      if (shared_free_vec[s]) shared_free_id = SharedIdW'(s);
    end
    shared_free_any = shared_free_vec != '0;
    op_id = (look_state_q[fetch_op_i.func] == L_IDLE) ? look_id_t'(fetch_op_i.func)
                                                      : look_id_t'(NumFunc + 32'(shared_free_id));
  end

  bsp_rr_arb #(
      .NumReq(NumLook)
  ) u_xlat_rr (
      .clk_i,
      .rst_ni,
      .req_i  (xlat_vec),
      .ptr_i  (xlat_ptr_q),
      .valid_o(xlat_any),
      .grant_o(),
      .index_o(xlat_id)
  );

  bsp_rr_arb #(
      .NumReq(NumLook)
  ) u_ready_rr (
      .clk_i,
      .rst_ni,
      .req_i  (ready_vec),
      .ptr_i  (ready_ptr_q),
      .valid_o(ready_any),
      .grant_o(),
      .index_o(ready_id)
  );

  bsp_rr_arb #(
      .NumReq(NumLook)
  ) u_done_rr (
      .clk_i,
      .rst_ni,
      .req_i  (look_done_vec),
      .ptr_i  (look_done_ptr_q),
      .valid_o(look_done_any),
      .grant_o(),
      .index_o(look_done_id)
  );

  assign ready_func = look_func[ready_id];

  // Sort the fetch table
  always_comb begin
    for (int i = 0; i < NumFetchTag; i++) begin
      idle_vec[i] = state_q[i] == F_IDLE;
      send_vec[i] = state_q[i] == F_SEND;
      done_vec[i] = state_q[i] == F_DONE;
    end
    idle_any = |idle_vec;
    send_any = |send_vec;
    done_any = |done_vec;
    idle_id  = lowest(idle_vec);
    send_id  = lowest(send_vec);
    done_id  = lowest(done_vec);
  end

  // Translate the ring address of the lookup that takes a fetch entry
  assign rsp_id = look_id_t'(xrsp_i.id);
  always_comb begin
    unique case (look_size_q[ready_id])
      LEAF_4K: ready_pa = {look_page_q[ready_id], look_iova_q[ready_id][11:0]};
      LEAF_2M: ready_pa = {look_page_q[ready_id][63:21], look_iova_q[ready_id][20:0]};
      LEAF_1G: ready_pa = {look_page_q[ready_id][63:30], look_iova_q[ready_id][29:0]};
      default: ready_pa = look_iova_q[ready_id];
    endcase
  end

  // Offer a lookup, give a translated lookup a fetch entry and offer a fetch
  assign xreq_load = xlat_any && (!xreq_valid_q || xreq_ready_i);
  assign take_entry = ready_any && idle_any;
  assign send_fail = send_any && (func_teardown_i[func_q[send_id]] || !func_bme_i[func_q[send_id]]);
  assign send_load = send_any && !send_fail && (!fetch_valid_q || fetch_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xreq_valid_q <= 1'b0;
      xreq_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_q <= '0;
    end else begin
      if (xreq_load) begin
        xreq_valid_q <= 1'b1;
        xreq_q <= '{
            func: look_func[xlat_id],
            qnum: look_queue_q[xlat_id],
            iova: look_iova_q[xlat_id],
            write: 1'b0,
            id: XlatIdW'(xlat_id)
        };
      end else if (xreq_ready_i) begin
        xreq_valid_q <= 1'b0;
      end
      if (send_load) begin
        fetch_valid_q <= 1'b1;
        fetch_q <= '{
            func: func_q[send_id],
            qnum: qid_queue(qid_q[send_id]),
            fetch_id: send_id,
            count: 4'(count_q[send_id]),
            addr: pa_q[send_id],
            epoch: epoch_q[send_id],
            xfunc: xfunc_q[send_id],
            read_ok: 1'b1
        };
      end else if (fetch_ready_i) begin
        fetch_valid_q <= 1'b0;
      end
    end
  end

  assign xreq_valid_o = xreq_valid_q;
  assign xreq_o = xreq_q;
  assign fetch_valid_o = fetch_valid_q;
  assign fetch_o = fetch_q;

  // Advance the round-robin pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_ptr_q <= '0;
      ready_ptr_q <= '0;
      look_done_ptr_q <= '0;
    end else begin
      if (xreq_load) xlat_ptr_q <= xlat_id + 1'b1;
      if (take_entry) ready_ptr_q <= ready_id + 1'b1;
      if (intake_q == I_IDLE && pick_look) look_done_ptr_q <= look_done_id + 1'b1;
    end
  end

  // Add the ring offset in two steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= 1'b0;
      addr_id_q <= '0;
      addr_low_q <= '0;
      addr_high_q <= '0;
    end else begin
      addr_valid_q <= fetch_op_valid_i;
      if (fetch_op_valid_i) begin
        addr_id_q   <= op_id;
        addr_low_q  <= {1'b0, fetch_op_i.base[23:0]} + 25'(fetch_op_i.index[15:3]);
        addr_high_q <= fetch_op_i.base[55:24];
      end
    end
  end

  assign addr_iova = {
    addr_high_q + 32'(addr_low_q[24]), addr_low_q[23:0], look_index_q[addr_id_q][2:0], 5'b0
  };

  // Step the lookups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_state_q <= '{default: L_IDLE};
      shared_func_q <= '0;
      look_queue_q <= '0;
      look_index_q <= '0;
      look_count_q <= '0;
      look_iova_q <= '0;
      look_page_q <= '0;
      look_size_q <= '{default: LEAF_4K};
      look_epoch_q <= '0;
      look_xfunc_q <= '0;
      look_status_q <= '{default: ST_OK};
    end else begin
      if (fetch_op_valid_i) begin
        look_state_q[op_id] <= L_ADDR;
        look_queue_q[op_id] <= qid_queue(fetch_op_i.qid);
        look_index_q[op_id] <= fetch_op_i.index;
        look_count_q[op_id] <= fetch_op_i.count;
        look_status_q[op_id] <= ST_OK;
        if (look_state_q[fetch_op_i.func] != L_IDLE) shared_func_q[shared_free_id] <= fetch_op_i.func;
      end

      if (addr_valid_q) begin
        look_state_q[addr_id_q] <= L_XLAT;
        look_iova_q[addr_id_q]  <= addr_iova;
      end

      if (xreq_load) look_state_q[xlat_id] <= L_XWAIT;

      if (xrsp_valid_i) begin
        if (xrsp_i.retry) begin
          look_state_q[rsp_id] <= L_XLAT;
        end else if (xrsp_i.fault != XF_NONE || !xrsp_i.leaf.read
                     || xrsp_i.leaf.func != look_func[rsp_id]) begin
          look_state_q[rsp_id]  <= L_DONE;
          look_status_q[rsp_id] <= ST_XLAT_FAULT;
        end else begin
          look_state_q[rsp_id] <= L_READY;
          look_page_q[rsp_id] <= xrsp_i.leaf.pa_page;
          look_size_q[rsp_id] <= xrsp_i.leaf.size;
          look_epoch_q[rsp_id] <= xrsp_i.leaf.epoch;
          look_xfunc_q[rsp_id] <= xrsp_i.leaf.func;
        end
      end

      // End a lookup of a function in teardown before it is sent, because a fresh table walk
      // would hold the teardown for several host round trips. A translated lookup that would
      // fail the gate ends too, so it never takes a fetch entry.
      for (int e = 0; e < NumLook; e++) begin
        if ((look_state_q[e] == L_XLAT && look_teardown[e]) || gate_vec[e]) begin
          look_state_q[e]  <= L_DONE;
          look_status_q[e] <= ST_GATE_DROP;
        end else if (stale_vec[e]) begin
          look_state_q[e] <= L_XLAT;
        end
      end

      if (take_entry) look_state_q[ready_id] <= L_IDLE;
      if (intake_free && cur_look_q) look_state_q[cur_look_id_q] <= L_IDLE;
    end
  end

  // Step the fetch table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: F_IDLE};
      func_q <= '0;
      qid_q <= '0;
      index_q <= '0;
      count_q <= '0;
      iova_q <= '0;
      pa_q <= '0;
      epoch_q <= '0;
      xfunc_q <= '0;
      status_q <= '{default: ST_OK};
    end else begin
      if (take_entry) begin
        state_q[idle_id] <= F_SEND;
        func_q[idle_id] <= ready_func;
        qid_q[idle_id] <= qid(ready_func, look_queue_q[ready_id]);
        index_q[idle_id] <= look_index_q[ready_id];
        count_q[idle_id] <= look_count_q[ready_id];
        iova_q[idle_id] <= look_iova_q[ready_id][63:8];
        pa_q[idle_id] <= ready_pa;
        epoch_q[idle_id] <= look_epoch_q[ready_id];
        xfunc_q[idle_id] <= look_xfunc_q[ready_id];
        status_q[idle_id] <= ST_OK;
      end

      // A fetch that would fail the gate is ended here, so it never waits for data
      if (send_fail) begin
        state_q[send_id]  <= F_DONE;
        status_q[send_id] <= ST_GATE_DROP;
      end else if (send_load) begin
        state_q[send_id] <= F_FLIGHT;
      end

      if (fetch_cpl_valid_i && fetch_cpl_i.last) begin
        state_q[cpl_id]  <= F_DONE;
        status_q[cpl_id] <= fetch_cpl_i.err ? fetch_cpl_i.status : ST_OK;
      end

      if (intake_free && !cur_look_q) state_q[cur_id_q] <= F_IDLE;
    end
  end

  // Count outstanding fetches per function
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        outstanding_q[f] <= outstanding_q[f]
                            + FetchCountW'(fetch_op_valid_i && fetch_op_i.func == func_t'(f))
                            - FetchCountW'(intake_free && cur_func_q == func_t'(f));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      fetch_room_o[f] = (look_state_q[f] == L_IDLE || shared_free_any)
                     && outstanding_q[f] < FetchCountW'(FetchMaxPerFunc) && slot_avail_i[f] != '0;
      busy_o[f] = outstanding_q[f] != '0;
    end
  end

  assign fetch_cap_o = slot_avail_i;
  assign reserve_valid_o = fetch_op_valid_i;
  assign reserve_o = '{func: fetch_op_i.func, count: fetch_op_i.count};

  // Land descriptor data by fetch id and ring position
  assign cpl_id = fetch_cpl_i.fetch_id;
  assign cpl_row = index_q[cpl_id][2:1] + fetch_cpl_i.offset[7:6];
  assign land_wr_row = {cpl_id, cpl_row};
  assign land_wr_even = fetch_cpl_valid_i && !fetch_cpl_i.err && |fetch_cpl_i.dw_en[7:0];
  assign land_wr_odd = fetch_cpl_valid_i && !fetch_cpl_i.err && |fetch_cpl_i.dw_en[15:8];

  bsp_ram_1r1w #(
      .Width(256),
      .Depth(NumFetchTag * 4)
  ) u_land_even (
      .clk_i,
      .rd_en_i  (land_rd_en),
      .rd_addr_i(land_rd_row),
      .rd_data_o(land_even_rdata),
      .wr_en_i  (land_wr_even),
      .wr_addr_i(land_wr_row),
      .wr_data_i(fetch_cpl_i.data[255:0])
  );

  bsp_ram_1r1w #(
      .Width(256),
      .Depth(NumFetchTag * 4)
  ) u_land_odd (
      .clk_i,
      .rd_en_i  (land_rd_en),
      .rd_addr_i(land_rd_row),
      .rd_data_o(land_odd_rdata),
      .wr_en_i  (land_wr_odd),
      .wr_addr_i(land_wr_row),
      .wr_data_i(fetch_cpl_i.data[511:256])
  );

  // Check the descriptor read back
  assign cur_index   = cur_base_q + RingIndexW'(cur_j_q);
  assign land_rd_en  = intake_q == I_READ;
  assign land_rd_row = {cur_id_q, cur_index[2:1]};

  always_comb begin
    desc = desc_t'(cur_odd_q ? land_odd_rdata : land_even_rdata);
    desc_bad = desc.dir > 2'd1 || desc.ctrl_rsvd != '0;
    desc_zero = desc.length == '0;
    desc_keep = !desc_bad && !desc_zero && !discard_rest_q;
    desc_addr = {iova_q[cur_id_q], cur_index[2:0], 5'b0};

    // Mark an offset past the device address width
    dev_off = {desc.dev_off[63:DevAddrW] != '0, desc.dev_off[DevAddrW-1:0]};
  end

  // Pick the next entry for intake. Ended lookups and ended fetches take turns, so neither kind
  // waits behind a run of the other.
  always_comb begin
    pick_any = done_any || look_done_any;
    pick_look = look_done_any && (!done_any || prefer_look_q);
    if (pick_look) begin
      pick_func = look_func[look_done_id];
      pick_qid = qid(look_func[look_done_id], look_queue_q[look_done_id]);
      pick_status = look_status_q[look_done_id];
    end else begin
      pick_func = func_q[done_id];
      pick_qid = qid_q[done_id];
      pick_status = status_q[done_id];
    end
  end

  // Step the intake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_q <= I_IDLE;
      cur_look_q <= 1'b0;
      prefer_look_q <= 1'b0;
      cur_id_q <= '0;
      cur_look_id_q <= '0;
      cur_func_q <= '0;
      cur_qid_q <= '0;
      cur_base_q <= '0;
      cur_count_q <= '0;
      cur_status_q <= ST_OK;
      cur_j_q <= '0;
      cur_odd_q <= 1'b0;
      discard_rest_q <= 1'b0;
      stop_q <= 1'b0;
      first_slot_q <= '0;
      last_slot_q <= '0;
    end else begin
      unique case (intake_q)
        I_IDLE: begin
          if (pick_any) begin
            cur_look_q <= pick_look;
            prefer_look_q <= !pick_look;
            cur_id_q <= done_id;
            cur_look_id_q <= look_done_id;
            cur_func_q <= pick_func;
            cur_qid_q <= pick_qid;
            cur_base_q <= pick_look ? look_index_q[look_done_id] : index_q[done_id];
            cur_count_q <= pick_look ? look_count_q[look_done_id] : count_q[done_id];
            cur_status_q <= pick_status;
            cur_j_q <= '0;
            discard_rest_q <= 1'b0;
            stop_q <= 1'b0;
            if (pick_status != ST_OK) intake_q <= I_MARK;
            else if (func_teardown_i[pick_func] || halted_i[pick_qid]) intake_q <= I_DROP;
            else intake_q <= I_READ;
          end
        end
        I_READ: begin
          cur_odd_q <= cur_index[0];
          intake_q  <= I_PROC;
        end
        I_PROC: begin
          if (alloc_valid_i) begin
            if (cur_j_q == '0) first_slot_q <= alloc_slot_i;
            last_slot_q <= alloc_slot_i;
            if (desc_bad) begin
              discard_rest_q <= 1'b1;
              stop_q <= 1'b1;
            end
            cur_j_q  <= cur_j_q + 1'b1;
            intake_q <= (cur_j_q + 1'b1 == cur_count_q) ? I_LINK : I_READ;
          end
        end
        I_MARK: begin
          if (alloc_valid_i) begin
            first_slot_q <= alloc_slot_i;
            last_slot_q <= alloc_slot_i;
            stop_q <= 1'b1;
            intake_q <= I_LINK;
          end
        end
        I_DROP: intake_q <= I_LINK;
        I_LINK: begin
          if (link_ready_i) intake_q <= I_LWAIT;
        end
        default: begin
          if (link_done_i) intake_q <= I_IDLE;
        end
      endcase
    end
  end

  assign intake_free = intake_q == I_LWAIT && link_done_i;

  // Take slots and publish the descriptors
  always_comb begin
    alloc_take_o = 1'b0;
    slot_write_valid_o = 1'b0;
    slot_write_o = '0;
    slot_write_o.slot = alloc_slot_i;
    slot_write_o.qid = cur_qid_q;
    slot_write_o.index = cur_index;
    append_valid_o = 1'b0;
    append_ctx_o = ctx_t'({desc.dir[0], cur_func_q});
    append_slot_o = alloc_slot_i;
    chain_valid_o = 1'b0;
    chain_prev_o = last_slot_q;
    chain_next_o = alloc_slot_i;
    unreserve_valid_o = 1'b0;
    unreserve_o = '{func: cur_func_q, count: cur_count_q};
    fault_valid_o = 1'b0;
    fault_o = '{func: cur_func_q, qnum: qid_queue(cur_qid_q), kind: FK_DESC, addr: desc_addr};

    if (intake_q == I_PROC && alloc_valid_i) begin
      alloc_take_o = 1'b1;
      slot_write_valid_o = 1'b1;
      slot_write_o.dir = dir_e'({1'b0, desc.dir[0]});
      slot_write_o.irq = desc.irq;
      slot_write_o.fence = desc.fence;
      slot_write_o.done = !desc_keep;
      slot_write_o.status = desc_bad && !discard_rest_q ? ST_DESC_ERR : ST_OK;
      slot_write_o.host_iova = desc.host_iova;
      slot_write_o.dev_off = dev_off;
      slot_write_o.length = desc.length;
      slot_write_o.cookie = desc.cookie;
      append_valid_o = desc_keep;
      chain_valid_o = cur_j_q != '0;
      fault_valid_o = desc_bad && !discard_rest_q;
    end

    if (intake_q == I_MARK && alloc_valid_i) begin
      alloc_take_o = 1'b1;
      slot_write_valid_o = 1'b1;
      slot_write_o.index = cur_base_q;
      slot_write_o.done = 1'b1;
      slot_write_o.status = cur_status_q;
      unreserve_valid_o = cur_count_q > 1;
      unreserve_o.count = cur_count_q - 1'b1;
    end

    if (intake_q == I_DROP) unreserve_valid_o = 1'b1;
  end

  assign link_valid_o = intake_q == I_LINK;
  assign link_o = '{
          qid: cur_qid_q,
          has_slot: cur_j_q != '0 || cur_status_q != ST_OK,
          stop: stop_q,
          first: first_slot_q,
          last: last_slot_q
      };

  // Report fetches that hold a translation of the old epoch, without a register so the
  // barrier never sees a holding late
  always_comb begin
    old_busy_o = '0;
    for (int i = 0; i < NumFetchTag; i++) begin
      if ((state_q[i] == F_SEND || state_q[i] == F_FLIGHT) && epoch_q[i] != epoch_i[func_q[i]]) begin
        old_busy_o[func_q[i]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Count what each function holds, lookup and fetch entries together
  logic [NumFunc-1:0][FetchCountW:0] held_count;
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      held_count[f] = '0;
      for (int e = 0; e < NumLook; e++) begin
        if (look_state_q[e] != L_IDLE && look_func[e] == func_t'(f)) held_count[f] += 1'b1;
      end
      for (int i = 0; i < NumFetchTag; i++) begin
        if (state_q[i] != F_IDLE && func_q[i] == func_t'(f)) held_count[f] += 1'b1;
      end
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_held
    `BSP_ASSERT(FetchHeldCount, held_count[f] == (FetchCountW + 1)'(outstanding_q[f]))
  end

  `BSP_ASSERT_STABLE(FetchXreqStable, xreq_valid_o, xreq_ready_i, xreq_o)
  `BSP_ASSERT_STABLE(FetchReqStable, fetch_valid_o, fetch_ready_i, fetch_o)
  initial begin
    assert (NumLook <= 2 ** (XlatIdW - 1))
    else $fatal(1, "lookup entries must fit the fetch half of the translation ids");
  end

  `BSP_ASSERT(FetchOpLookupFree, fetch_op_valid_i |-> look_state_q[op_id] == L_IDLE)
  `BSP_ASSERT(FetchOpOwnQueue, fetch_op_valid_i |-> qid_func(fetch_op_i.qid) == fetch_op_i.func)
  `BSP_ASSERT(FetchAddrPending, addr_valid_q |-> look_state_q[addr_id_q] == L_ADDR)
  `BSP_ASSERT(FetchRspWaiting, xrsp_valid_i |-> look_state_q[rsp_id] == L_XWAIT)
  `BSP_ASSERT(FetchEntryCurrent,
              take_entry |-> look_epoch_q[ready_id] == epoch_i[ready_func] && func_bme_i[ready_func])
  `BSP_ASSERT(FetchCplInFlight, fetch_cpl_valid_i |-> state_q[cpl_id] == F_FLIGHT)
  `BSP_ASSERT(FetchFreeOnce,
              intake_free |-> (cur_look_q ? look_state_q[cur_look_id_q] == L_DONE
                                          : state_q[cur_id_q] == F_DONE))
  `BSP_ASSERT(FetchLookupNoData, intake_q == I_READ || intake_q == I_PROC |-> !cur_look_q)
  `BSP_ASSERT(FetchSlotReserved, intake_q == I_PROC || intake_q == I_MARK |-> alloc_valid_i)
  `BSP_ASSERT(
      FetchCountRange,
      fetch_op_valid_i |-> fetch_op_i.count != '0 && fetch_op_i.count <= DescCountW'(FetchMaxDesc))
`endif

endmodule
