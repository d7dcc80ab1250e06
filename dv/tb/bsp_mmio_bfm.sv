// Controller host-request model

module bsp_mmio_bfm
  import bsp_pkg::*;
  import bsp_mem_pkg::*;
  import bsp_tb_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,

  output logic   cq_valid_o,
  input  logic   cq_ready_i,
  output logic   cq_sop_o,
  output logic   cq_eop_o,
  output hdr_t   cq_hdr_o,
  output func_t  cq_func_o,
  output logic [BarW-1:0] cq_bar_o,
  output lanes_t cq_dw_en_o,
  output data_t  cq_data_o,
  input  logic   cq_np_ok_i,

  input  logic   cc_valid_i,
  output logic   cc_ready_o,
  input  logic   cc_sop_i,
  input  logic   cc_eop_i,
  input  hdr_t   cc_hdr_i,
  input  func_t  cc_func_i,
  input  lanes_t cc_dw_en_i,
  input  data_t  cc_data_i
);

  // Status given to reads lost to a reset
  localparam int StatusNone = -1;

  int unsigned cc_stall_pct = 0;

  // Present reads even while cq_np_ok_i is low, as a misbehaving controller would
  bit ignore_np_ok = 0;
  bsp_rng rng = new(5);

  function automatic void set_seed(int unsigned value);
    rng = new(value * 13 + 11);
  endfunction

  typedef struct {
    int id;
    int func;
    int bar;
    addr_t addr;
    longint unsigned data;
    int bytes;
    bit write;
    int tag;
  } mmio_req_t;

  typedef struct {
    longint unsigned data;
    int status;
  } mmio_rsp_t;

  mmio_req_t pending[$];
  mmio_req_t reads_out[int];
  mmio_rsp_t responses[int];
  longint unsigned accept_cycle[int];
  int next_id;
  int next_tag;

  mmio_req_t presented;
  bit presenting;

  // Build the single CQ beat of a request
  function automatic void drive(mmio_req_t req);
    lanes_t lanes = '0;
    data_t data = '0;
    hdr_t hdr = mem_hdr(req.addr, 13'(req.bytes), req.write, 8'(req.tag));
    for (int k = 0; k < req.bytes; k++) begin
      int position = int'(req.addr[5:0]) + k;
      data[8 * position +: 8] = 8'(req.data >> (8 * k));
      lanes[position / 4] = req.write;
    end
    cq_valid_o <= 1'b1;
    cq_sop_o <= 1'b1;
    cq_eop_o <= 1'b1;
    cq_hdr_o <= hdr;
    cq_func_o <= func_t'(req.func);
    cq_bar_o <= BarW'(req.bar);
    cq_dw_en_o <= lanes;
    cq_data_o <= data;
  endfunction

  // Oldest request, letting posted writes pass a held read. A read accepted at this edge has
  // not yet lowered cq_np_ok_i, so no read follows it until the next edge.
  function automatic bit pick(output mmio_req_t req, input bit read_taken);
    foreach (pending[i]) begin
      if (pending[i].write || ((cq_np_ok_i || ignore_np_ok) && !read_taken)) begin
        req = pending[i];
        pending.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int enqueue(int func, int bar, int offset, longint unsigned data, int bytes,
                                 bit write);
    mmio_req_t req;
    req.id = next_id++;
    req.func = func;
    req.bar = bar;
    req.addr = bar_base(func, bar) + addr_t'(offset);
    req.data = data;
    req.bytes = bytes;
    req.write = write;
    req.tag = 0;
    if (!write) begin
      req.tag = next_tag;
      next_tag = (next_tag + 1) % 256;
    end
    pending.push_back(req);
    return req.id;
  endfunction

  task automatic mmio_write(input int func, input int bar, input int offset,
                            input longint unsigned data, input int bytes);
    int id = enqueue(func, bar, offset, data, bytes, 1);
    model_mmio_write(func, bar, offset, data, bytes);
    while (!accept_cycle.exists(id)) @(posedge clk_i);
  endtask

  task automatic mmio_read(input int func, input int bar, input int offset, input int bytes,
                           output longint unsigned data, output int status);
    int id = enqueue(func, bar, offset, 0, bytes, 0);
    while (!responses.exists(id)) @(posedge clk_i);
    data = responses[id].data;
    status = responses[id].status;
    responses.delete(id);
  endtask

  // Post a write without waiting for it
  function automatic void mmio_post(int func, int bar, int offset, longint unsigned data,
                                    int bytes);
    void'(enqueue(func, bar, offset, data, bytes, 1));
    model_mmio_write(func, bar, offset, data, bytes);
  endfunction

  function automatic longint unsigned accepted_at(int id);
    return accept_cycle.exists(id) ? accept_cycle[id] : 0;
  endfunction

  function automatic int last_id();
    return next_id - 1;
  endfunction

  // Match one completion against its read
  function automatic void take_completion(hdr_t hdr, int func, data_t data, lanes_t lanes);
    cpl_hdr_t ch = cpl_hdr_t'(hdr);
    int match = -1;
    mmio_rsp_t rsp;
    foreach (reads_out[id])
      if (reads_out[id].tag == int'(ch.tag)) match = id;
    if (match < 0) begin
      tb_error($sformatf("CC completion for tag %0d with no read outstanding", ch.tag));
      return;
    end
    begin
      mmio_req_t req = reads_out[match];
      int dws = (int'(req.addr[1:0]) + req.bytes + 3) / 4;
      reads_out.delete(match);
      rsp.data = 0;
      rsp.status = int'(ch.status);
      if (ch.dw0.kind != TypeCpl)
        tb_error($sformatf("CC type %b is not a completion", ch.dw0.kind));
      if (func != req.func)
        tb_error($sformatf("CC function %0d for a read of function %0d", func, req.func));
      if (ch.status == CPL_SC) begin
        if (ch.dw0.fmt != FmtData3 || int'(ch.dw0.length) != dws ||
            int'(ch.byte_count) != req.bytes || ch.lower_addr != req.addr[6:0])
          tb_error($sformatf("CC for read %h+%0d: fmt %b length %0d byte count %0d lower %h",
                             req.addr, req.bytes, ch.dw0.fmt, ch.dw0.length, ch.byte_count,
                             ch.lower_addr));
        for (int k = 0; k < req.bytes; k++)
          rsp.data |= longint'(data[8 * (int'(req.addr[5:0]) + k) +: 8]) << (8 * k);
        for (int i = 0; i < 16; i++)
          if (lanes[i] != (i >= int'(req.addr[5:2]) && i < int'(req.addr[5:2]) + dws))
            tb_error($sformatf("CC for read %h has dword lanes %h", req.addr, lanes));
      end else if (ch.dw0.fmt != FmtNoData3 || ch.dw0.length != 0) begin
        tb_error($sformatf("CC error completion with fmt %b length %0d", ch.dw0.fmt,
                           ch.dw0.length));
      end
      responses[match] = rsp;
    end
  endfunction

  initial begin
    cq_valid_o = 1'b0;
    cq_sop_o = 1'b0;
    cq_eop_o = 1'b0;
    cq_hdr_o = '0;
    cq_func_o = '0;
    cq_bar_o = '0;
    cq_dw_en_o = '0;
    cq_data_o = '0;
    cc_ready_o = 1'b0;
    presenting = 0;
  end

  // Release callers of requests lost to a reset
  function automatic void drop_all();
    mmio_rsp_t lost;
    lost.data = 0;
    lost.status = StatusNone;
    if (presenting) pending.push_front(presented);
    presenting = 0;
    foreach (pending[i]) begin
      accept_cycle[pending[i].id] = 0;
      if (!pending[i].write) responses[pending[i].id] = lost;
    end
    foreach (reads_out[id]) responses[id] = lost;
    pending.delete();
    reads_out.delete();
  endfunction

  // Model state changes at the edge and is read again within the same edge
  /* verilator lint_off BLKSEQ */
  // Request driver
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_all();
      cq_valid_o <= 1'b0;
    end else begin
      automatic bit read_taken = 0;
      if (presenting && cq_ready_i) begin
        accept_cycle[presented.id] = cycle;
        if (!presented.write) begin
          reads_out[presented.id] = presented;
          read_taken = 1;
        end
        presenting = 0;
        cq_valid_o <= 1'b0;
      end
      if (!presenting && pick(presented, read_taken)) begin
        presenting = 1;
        drive(presented);
      end
    end
  end

  // Completion intake
  hdr_t cc_hdr;
  func_t cc_func;
  data_t cc_first;
  lanes_t cc_lanes;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cc_ready_o <= 1'b0;
    end else begin
      if (cc_valid_i && cc_ready_o) begin
        if (cc_sop_i) begin
          cc_hdr = cc_hdr_i;
          cc_func = cc_func_i;
          cc_first = cc_data_i;
          cc_lanes = cc_dw_en_i;
        end
        if (cc_eop_i) take_completion(cc_hdr, int'(cc_func), cc_first, cc_lanes);
      end
      cc_ready_o <= !rng.chance(cc_stall_pct);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
