// Descriptor contexts of one direction

`include "bsp_assert.svh"

module bsp_sched_ctx
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
#(
    parameter bit D2h = 1'b0,
    parameter int unsigned OutDepth = 8,
    parameter int unsigned XlatDepth = 4,
    parameter int unsigned IssuedDepth = 4,
    parameter int unsigned FaultDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input func_mask_t               teardown_i,
    input func_mask_t               scrub_i,
    input func_mask_t               epoch_i,
    input func_sb_t   [NumFunc-1:0] func_sb_i,

    // Work accepted for this direction
    input  logic       work_valid_i,
    input  work_t      work_i,
    output func_mask_t stage_free_o,

    // Translation
    output logic      xlat_valid_o,
    input  logic      xlat_ready_i,
    output xlat_req_t xlat_o,
    input  logic      xlat_rsp_valid_i,
    input  xlat_rsp_t xlat_rsp_i,

    // Picks
    input  logic                                    pick_valid_i,
    input  func_t                                   pick_func_i,
    output logic                                    accept_o,
    output logic                                    issue_busy_o,
    output func_mask_t                              has_work_o,
    output func_mask_t                              ready_o,
    output logic       [NumFunc-1:0][  ReqLenW-1:0] len_o,
    output logic       [NumFunc-1:0][ReqLinesW-1:0] lines_o,

    // Requests
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output sched_req_t req_o,

    // End of descriptor, written directly for writes only
    output logic    issued_valid_o,
    input  logic    issued_ready_i,
    output issued_t issued_o,

    output logic   fault_valid_o,
    input  logic   fault_ready_i,
    output fault_t fault_o,

    output func_mask_t old_busy_o,
    output func_mask_t busy_o
);

  localparam int unsigned DescW = $bits(ctx_desc_t);
  localparam int unsigned LeafW = $bits(xlat_leaf_t);
  localparam int unsigned ReqW = $bits(sched_req_t);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned XlatCountW = $clog2(XlatDepth + 1);
  localparam int unsigned IssuedCountW = $clog2(IssuedDepth + 1);
  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);
  localparam int unsigned NumStage = 3;

  typedef struct packed {
    logic valid;
    ctx_op_e op;
    func_t func;
    logic kill;
    logic epoch;
    logic [CtxOffsetW-1:0] offset;
    logic [ReqCountW-1:0] count;
    req_len_t len;
    logic [ReqLinesW-1:0] lines;
  } stage1_t;

  typedef struct packed {
    stage1_t base;
    ctx_desc_t desc;
    xlat_leaf_t leaf;
    logic [32:0] host_lo;
    logic [32:0] dev_lo;
    logic [DescLenW-1:0] remain;
  } stage2_t;

  typedef struct packed {
    stage1_t base;
    ctx_desc_t desc;
    xlat_leaf_t leaf;
    host_addr_t host;
    dev_addr_t dev;
    req_len_t len;
    logic [9:0] split;
    logic [DescLenW-1:0] remain_after;
    logic [CtxOffsetW-1:0] offset_after;
    logic [29:0] next_lo;
  } stage3_t;

  // Context state
  func_mask_t active_q, staged_q, sel_q, len_valid_q, leaf_valid_q, leaf_epoch_q;
  func_mask_t pending_q, stale_q, fault_q, busy_q;
  logic [NumFunc-1:0][CtxOffsetW-1:0] offset_q;
  logic [NumFunc-1:0][ReqCountW-1:0] count_q;
  logic [NumFunc-1:0][ReqLenW-1:0] len_q;
  logic [NumFunc-1:0][ReqLinesW-1:0] lines_q;

  stage1_t s1_q;
  stage2_t s2_q;
  stage3_t s3_q;

  // Queues toward the outputs
  logic out_push, out_ready;
  sched_req_t out_entry;
  logic [OutCountW-1:0] out_count;
  logic [OutDepth-1:0] out_entry_valid;
  logic [OutDepth-1:0][ReqW-1:0] out_entries;
  logic xlat_push, xlat_in_ready;
  xlat_req_t xlat_entry;
  logic [XlatCountW-1:0] xlat_count;
  logic issued_push, issued_in_ready;
  issued_t issued_entry;
  logic [IssuedCountW-1:0] issued_count;
  logic fault_push, fault_in_ready;
  fault_t fault_entry;
  logic [FaultCountW-1:0] fault_count;

  // Launch
  func_mask_t leaf_ok, fault_cand, discard_cand, prep_cand, other_cand;
  logic other_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index is enough here
  func_mask_t other_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  func_t other_func;
  func_t other_ptr_q;
  logic launch;
  ctx_op_e launch_op;
  func_t launch_func;
  logic [2:0] inflight_out, inflight_xlat, inflight_issued, inflight_fault;
  logic out_ok, xlat_ok, issued_ok, fault_ok, end_ok;

  // RAM ports
  logic desc_wr;
  logic [FuncW:0] desc_wr_addr, desc_rd_addr;
  logic [DescW-1:0] desc_rdata;
  logic leaf_wr;
  logic [LeafW-1:0] leaf_rdata;

  // Translation answer
  func_t rsp_func;
  logic rsp_hit;

  // Writeback
  logic s3_live, finish;
  func_t s3_func;
  req_len_t first_len, next_len;
  logic [ReqLinesW-1:0] first_lines, next_lines;
  logic crossing, done;
  host_addr_t pa;

  // Work arrives already sorted by direction
  func_t work_func;
  assign work_func = work_i.func;
  /* verilator lint_off UNUSEDSIGNAL */
  dir_e work_dir;
  assign work_dir = work_i.dir;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count passes that will push into each queue
  logic [NumStage-1:0] stage_valid;
  ctx_op_e [NumStage-1:0] stage_op;

  assign stage_valid = {s3_q.base.valid, s2_q.base.valid, s1_q.valid};
  assign stage_op = {s3_q.base.op, s2_q.base.op, s1_q.op};

  always_comb begin
    inflight_out = '0;
    inflight_xlat = '0;
    inflight_issued = '0;
    inflight_fault = '0;
    for (int unsigned s = 0; s < NumStage; s++) begin
      if (stage_valid[s]) begin
        if (stage_op[s] == OP_ISSUE || (!D2h && stage_op[s] != OP_PREP)) inflight_out += 3'd1;
        if (stage_op[s] == OP_PREP) inflight_xlat += 3'd1;
        if (D2h && stage_op[s] != OP_PREP) inflight_issued += 3'd1;
        if (stage_op[s] == OP_FAULT) inflight_fault += 3'd1;
      end
    end
  end

  assign out_ok = (32'(out_count) + 32'(inflight_out)) < OutDepth;
  assign xlat_ok = (32'(xlat_count) + 32'(inflight_xlat)) < XlatDepth;
  assign issued_ok = !D2h || ((32'(issued_count) + 32'(inflight_issued)) < IssuedDepth);
  assign fault_ok = (32'(fault_count) + 32'(inflight_fault)) < FaultDepth;
  assign end_ok = D2h ? issued_ok : out_ok;
  assign accept_o = out_ok && issued_ok;

  // Find contexts that need a non-issue pass
  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      leaf_ok[f] = leaf_valid_q[f] && (leaf_epoch_q[f] == epoch_i[f]);
      fault_cand[f] = active_q[f] && fault_q[f] && !busy_q[f];
      discard_cand[f] = teardown_i[f] && active_q[f] && !busy_q[f] && !fault_q[f];
      prep_cand[f] = active_q[f] && !teardown_i[f] && !busy_q[f] && !pending_q[f] && !fault_q[f]
                     && (!len_valid_q[f] || !leaf_ok[f]);
    end
    other_cand = (fault_cand & {NumFunc{fault_ok && end_ok}})
                 | (discard_cand & {NumFunc{end_ok}})
                 | (prep_cand & {NumFunc{xlat_ok}});
  end

  bsp_sched_rr #(
      .N(NumFunc)
  ) u_other_rr (
      .clk_i,
      .rst_ni,
      .req_i   (other_cand),
      .ptr_i   (other_ptr_q),
      .any_o   (other_any),
      .onehot_o(other_onehot),
      .index_o (other_func)
  );

  // Give the slot to a pick, else to another pass
  always_comb begin
    launch = 1'b0;
    launch_op = OP_ISSUE;
    launch_func = pick_func_i;
    if (pick_valid_i) begin
      launch = 1'b1;
    end else if (other_any) begin
      launch = 1'b1;
      launch_func = other_func;
      if (fault_cand[other_func]) launch_op = OP_FAULT;
      else if (discard_cand[other_func]) launch_op = OP_DISCARD;
      else launch_op = OP_PREP;
    end
  end

  assign issue_busy_o = pick_valid_i || (s1_q.valid && s1_q.op == OP_ISSUE)
                        || (s2_q.base.valid && s2_q.base.op == OP_ISSUE)
                        || (s3_q.base.valid && s3_q.base.op == OP_ISSUE);

  // Write arriving work into the staged half, or the active half when idle
  assign desc_wr = work_valid_i;
  assign desc_wr_addr = {work_func, active_q[work_func] ? !sel_q[work_func] : sel_q[work_func]};
  assign desc_rd_addr = {launch_func, sel_q[launch_func]};

  bsp_ram_1r1w #(
      .Width(DescW),
      .Depth(2 * NumFunc)
  ) u_desc_ram (
      .clk_i,
      .rd_en_i(launch),
      .rd_addr_i(desc_rd_addr),
      .rd_data_o(desc_rdata),
      .wr_en_i(desc_wr),
      .wr_addr_i(desc_wr_addr),
      .wr_data_i(ctx_desc_t'({
        work_i.qnum, work_i.slot, work_i.host_iova, work_i.dev_off, work_i.length
      }))
  );

  // Hold the leaf of each context
  assign rsp_func = func_t'(xlat_rsp_i.id);
  assign rsp_hit = xlat_rsp_valid_i && pending_q[rsp_func];
  assign leaf_wr = rsp_hit && !stale_q[rsp_func] && !xlat_rsp_i.retry
                   && (xlat_rsp_i.fault == XF_NONE);

  bsp_ram_1r1w #(
      .Width(LeafW),
      .Depth(NumFunc)
  ) u_leaf_ram (
      .clk_i,
      .rd_en_i  (launch && leaf_valid_q[launch_func]),
      .rd_addr_i(launch_func),
      .rd_data_o(leaf_rdata),
      .wr_en_i  (leaf_wr),
      .wr_addr_i(rsp_func),
      .wr_data_i(xlat_rsp_i.leaf)
  );

  // Capture context registers while the RAMs read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= launch;
      s1_q.op <= launch_op;
      s1_q.func <= launch_func;
      s1_q.kill <= scrub_i[launch_func];
      s1_q.epoch <= leaf_epoch_q[launch_func];
      s1_q.offset <= offset_q[launch_func];
      s1_q.count <= count_q[launch_func];
      s1_q.len <= len_q[launch_func];
      s1_q.lines <= lines_q[launch_func];
    end
  end

  // Add the low address halves and the remainder
  ctx_desc_t desc_read;

  assign desc_read = ctx_desc_t'(desc_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q.base <= s1_q;
      s2_q.base.kill <= s1_q.kill || scrub_i[s1_q.func];
      s2_q.desc <= desc_read;
      s2_q.leaf <= xlat_leaf_t'(leaf_rdata);
      s2_q.host_lo <= {1'b0, desc_read.host_iova[31:0]} + {1'b0, s1_q.offset};
      s2_q.dev_lo <= {1'b0, desc_read.dev_off[31:0]} + {1'b0, s1_q.offset};
      s2_q.remain <= desc_read.length - s1_q.offset;
    end
  end

  // Split size from MRRS or MPS, at most 512 bytes
  function automatic logic [9:0] split_bytes(logic [2:0] code);
    return (code >= 3'd2) ? 10'd512 : (10'd128 << code);
  endfunction

  // Bytes up to the next split boundary, or the remainder if smaller
  function automatic req_len_t chunk(logic [DescLenW-1:0] remain, logic [8:0] addr_lo,
                                     logic [9:0] split);
    logic [9:0] room;
    room = split - {1'b0, addr_lo & 9'(split - 10'd1)};
    return (remain < DescLenW'(room)) ? req_len_t'(remain) : req_len_t'(room);
  endfunction

  // Number of 64-byte lines a request touches
  function automatic logic [ReqLinesW-1:0] line_count(logic [5:0] addr_lo, req_len_t len);
    logic [10:0] span;
    span = 11'(addr_lo) + 11'(len) + 11'd63;
    return ReqLinesW'(span >> 6);
  endfunction

  // Add the high address halves and size the request
  logic [9:0] s2_split;
  req_len_t s2_len;

  assign s2_split = split_bytes(
      D2h ? func_sb_i[s2_q.base.func].mps : func_sb_i[s2_q.base.func].mrrs
  );
  assign s2_len = (s2_q.base.op == OP_ISSUE) ? s2_q.base.len : chunk(
      s2_q.remain, s2_q.host_lo[8:0], s2_split
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q.base <= s2_q.base;
      s3_q.base.kill <= s2_q.base.kill || scrub_i[s2_q.base.func];
      s3_q.desc <= s2_q.desc;
      s3_q.leaf <= s2_q.leaf;
      s3_q.host <= {s2_q.desc.host_iova[63:32] + 32'(s2_q.host_lo[32]), s2_q.host_lo[31:0]};
      s3_q.dev <= {s2_q.desc.dev_off[47:32] + 16'(s2_q.dev_lo[32]), s2_q.dev_lo[31:0]};
      s3_q.len <= s2_len;
      s3_q.split <= s2_split;

      // Only an issue pass moves on, and it uses the length the pick charged
      s3_q.remain_after <= s2_q.remain - DescLenW'(s2_q.base.len);
      s3_q.offset_after <= s2_q.base.offset + CtxOffsetW'(s2_q.base.len);
      s3_q.next_lo <= s2_q.host_lo[29:0] + 30'(s2_q.base.len);
    end
  end

  // Find the next request, a leaf crossing or the end
  assign s3_live = s3_q.base.valid && !s3_q.base.kill && !scrub_i[s3_q.base.func];
  assign s3_func = s3_q.base.func;
  assign first_len = s3_q.len;
  assign first_lines = line_count(s3_q.host[5:0], s3_q.len);
  assign next_len = chunk(s3_q.remain_after, s3_q.next_lo[8:0], s3_q.split);
  assign next_lines = line_count(s3_q.next_lo[5:0], next_len);
  assign done = (s3_q.remain_after == '0);

  always_comb begin
    unique case (s3_q.leaf.size)
      LEAF_4K: crossing = (s3_q.next_lo[11:0] == '0);
      LEAF_2M: crossing = (s3_q.next_lo[20:0] == '0);
      LEAF_1G: crossing = (s3_q.next_lo[29:0] == '0);
      default: crossing = 1'b0;
    endcase
  end

  // Physical address inside the held leaf
  always_comb begin
    unique case (s3_q.leaf.size)
      LEAF_4K: pa = {s3_q.leaf.pa_page, s3_q.host[11:0]};
      LEAF_2M: pa = {s3_q.leaf.pa_page[HostAddrW-1:21], s3_q.host[20:0]};
      LEAF_1G: pa = {s3_q.leaf.pa_page[HostAddrW-1:30], s3_q.host[29:0]};
      default: pa = s3_q.host;
    endcase
  end

  assign finish = s3_live && ((s3_q.base.op == OP_ISSUE && done)
                              || s3_q.base.op == OP_DISCARD || s3_q.base.op == OP_FAULT);

  // Build the request or the end-of-descriptor record
  always_comb begin
    out_entry = '0;
    out_entry.func = s3_func;
    out_entry.qnum = s3_q.desc.qnum;
    out_entry.slot = s3_q.desc.slot;
    out_entry.epoch = s3_q.base.epoch;
    out_entry.xfunc = s3_q.leaf.func;
    out_entry.perm_ok = D2h ? s3_q.leaf.write : s3_q.leaf.read;
    out_entry.host_addr = pa;
    out_entry.dev_off = s3_q.dev;
    out_entry.len = s3_q.len;
    out_entry.lines = s3_q.base.lines;
    out_entry.status = ST_OK;
    out_entry.hdr = D2h ? '0 : mem_hdr(pa, 13'(s3_q.len), 1'b0, 8'h00);
    out_entry.void_req = !s3_live;
    out_push = 1'b0;
    unique case (s3_q.base.op)
      OP_ISSUE: begin
        out_push = s3_q.base.valid && (s3_live || !D2h);
        out_entry.last = done;
        out_entry.count = s3_q.base.count + ReqCountW'(1);
      end
      OP_DISCARD, OP_FAULT: begin
        out_push = !D2h && s3_live;
        out_entry.marker = 1'b1;
        out_entry.last = 1'b1;
        out_entry.count = s3_q.base.count;
        out_entry.status = (s3_q.base.op == OP_FAULT) ? ST_XLAT_FAULT : ST_GATE_DROP;
      end
      default: ;
    endcase
  end

  // Report the end of a write descriptor directly
  always_comb begin
    issued_push = 1'b0;
    issued_entry.slot = s3_q.desc.slot;
    issued_entry.count = s3_q.base.count;
    issued_entry.status = ST_OK;
    if (D2h && s3_live) begin
      unique case (s3_q.base.op)
        OP_ISSUE: begin
          issued_push = done;
          issued_entry.count = s3_q.base.count + ReqCountW'(1);
        end
        OP_DISCARD: begin
          issued_push = 1'b1;
          issued_entry.status = ST_GATE_DROP;
        end
        OP_FAULT: begin
          issued_push = 1'b1;
          issued_entry.status = ST_XLAT_FAULT;
        end
        default: ;
      endcase
    end
  end

  // Log a translation fault and ask for leaves
  assign fault_push = s3_live && (s3_q.base.op == OP_FAULT);
  assign fault_entry = '{func: s3_func, qnum: s3_q.desc.qnum, kind: FK_XLAT, addr: s3_q.host};
  assign xlat_push = s3_live && (s3_q.base.op == OP_PREP) && !leaf_ok[s3_func]
                     && !pending_q[s3_func];
  assign xlat_entry = '{
          func: s3_func,
          iova: s3_q.host,
          write: D2h,
          id: XlatIdW'({D2h, s3_func})
      };

  // Decode the events of each context
  func_mask_t arrive, at_s3, rsp_here;

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      arrive[f] = work_valid_i && (work_func == func_t'(f));
      at_s3[f] = s3_q.base.valid && (s3_func == func_t'(f));
      rsp_here[f] = rsp_hit && (rsp_func == func_t'(f));
    end
  end

  // Update context registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      staged_q <= '0;
      sel_q <= '0;
      len_valid_q <= '0;
      leaf_valid_q <= '0;
      leaf_epoch_q <= '0;
      pending_q <= '0;
      stale_q <= '0;
      fault_q <= '0;
      busy_q <= '0;
      offset_q <= '0;
      count_q <= '0;
      len_q <= '0;
      lines_q <= '0;
      other_ptr_q <= '0;
    end else begin
      if (!pick_valid_i && other_any) other_ptr_q <= other_func + func_t'(1);

      for (int unsigned f = 0; f < NumFunc; f++) begin
        // Busy from launch to writeback
        if (launch && (launch_func == func_t'(f))) busy_q[f] <= 1'b1;
        else if (at_s3[f]) busy_q[f] <= 1'b0;

        // Drop a leaf whose epoch is gone
        if (leaf_valid_q[f] && (leaf_epoch_q[f] != epoch_i[f])) leaf_valid_q[f] <= 1'b0;

        // Take the translation answer
        if (rsp_here[f]) begin
          pending_q[f] <= 1'b0;
          stale_q[f]   <= 1'b0;
          if (!stale_q[f] && !xlat_rsp_i.retry) begin
            if (xlat_rsp_i.fault != XF_NONE || xlat_rsp_i.leaf.func != func_t'(f)
                || !(D2h ? xlat_rsp_i.leaf.write : xlat_rsp_i.leaf.read)) begin
              fault_q[f] <= 1'b1;
            end else begin
              leaf_valid_q[f] <= 1'b1;
              leaf_epoch_q[f] <= xlat_rsp_i.leaf.epoch;
            end
          end
        end

        // Accept work
        if (arrive[f]) begin
          if (active_q[f]) staged_q[f] <= 1'b1;
          else active_q[f] <= 1'b1;
        end

        // Write back a pass
        if (at_s3[f] && s3_live) begin
          unique case (s3_q.base.op)
            OP_ISSUE: begin
              offset_q[f] <= s3_q.offset_after;
              count_q[f] <= s3_q.base.count + ReqCountW'(1);
              len_q[f] <= next_len;
              lines_q[f] <= next_lines;
              if (crossing) leaf_valid_q[f] <= 1'b0;
            end
            OP_PREP: begin
              len_valid_q[f] <= 1'b1;
              len_q[f] <= first_len;
              lines_q[f] <= first_lines;
              if (xlat_push) pending_q[f] <= 1'b1;
            end
            default: ;
          endcase
        end

        // Move the staged descriptor up
        if (at_s3[f] && finish) begin
          sel_q[f] <= !sel_q[f];
          active_q[f] <= staged_q[f] || arrive[f];
          staged_q[f] <= 1'b0;
          offset_q[f] <= '0;
          count_q[f] <= '0;
          len_valid_q[f] <= 1'b0;
          leaf_valid_q[f] <= 1'b0;
          fault_q[f] <= 1'b0;
          if (pending_q[f] && !rsp_here[f]) stale_q[f] <= 1'b1;
        end

        // Scrub the function
        if (scrub_i[f]) begin
          active_q[f] <= 1'b0;
          staged_q[f] <= 1'b0;
          len_valid_q[f] <= 1'b0;
          leaf_valid_q[f] <= 1'b0;
          fault_q[f] <= 1'b0;
          offset_q[f] <= '0;
          count_q[f] <= '0;
          if (pending_q[f] && !rsp_here[f]) stale_q[f] <= 1'b1;
        end
      end
    end
  end

  // Output queues
  bsp_sched_queue #(
      .Width(ReqW),
      .Depth(OutDepth)
  ) u_out_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i   (out_push),
      .in_ready_o   (out_ready),
      .in_data_i    (out_entry),
      .out_valid_o  (req_valid_o),
      .out_ready_i  (req_ready_i),
      .out_data_o   (req_o),
      .count_o      (out_count),
      .entry_valid_o(out_entry_valid),
      .entry_o      (out_entries)
  );

  bsp_fifo #(
      .Width($bits(xlat_req_t)),
      .Depth(XlatDepth)
  ) u_xlat_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (xlat_push),
      .in_ready_o (xlat_in_ready),
      .in_data_i  (xlat_entry),
      .out_valid_o(xlat_valid_o),
      .out_ready_i(xlat_ready_i),
      .out_data_o (xlat_o),
      .count_o    (xlat_count)
  );

  // Report write descriptor ends here. Read descriptors end on the RQ side, where drops are seen.
  if (D2h) begin : g_issued
    bsp_fifo #(
        .Width($bits(issued_t)),
        .Depth(IssuedDepth)
    ) u_issued_fifo (
        .clk_i,
        .rst_ni,
        .clear_i    (1'b0),
        .in_valid_i (issued_push),
        .in_ready_o (issued_in_ready),
        .in_data_i  (issued_entry),
        .out_valid_o(issued_valid_o),
        .out_ready_i(issued_ready_i),
        .out_data_o (issued_o),
        .count_o    (issued_count)
    );
  end else begin : g_no_issued
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_issued;
    assign unused_issued = ^{issued_ready_i, issued_entry};
    /* verilator lint_on UNUSEDSIGNAL */
    assign issued_in_ready = 1'b1;
    assign issued_valid_o = 1'b0;
    assign issued_o = '0;
    assign issued_count = '0;
  end

  bsp_fifo #(
      .Width($bits(fault_t)),
      .Depth(FaultDepth)
  ) u_fault_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (fault_push),
      .in_ready_o (fault_in_ready),
      .in_data_i  (fault_entry),
      .out_valid_o(fault_valid_o),
      .out_ready_i(fault_ready_i),
      .out_data_o (fault_o),
      .count_o    (fault_count)
  );

  // Summary toward the pick and the function unit
  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      ready_o[f] = active_q[f] && len_valid_q[f] && leaf_ok[f] && !busy_q[f] && !pending_q[f]
                   && !fault_q[f] && !teardown_i[f];
    end
  end

  assign has_work_o = active_q;
  assign len_o = len_q;
  assign lines_o = lines_q;

  for (genvar f = 0; f < NumFunc; f++) begin : g_stage_free
    assign stage_free_o[f] = !staged_q[f];
  end

  // Report holdings of the old epoch and of any state
  func_t [OutDepth-1:0] out_func;
  logic [OutDepth-1:0] out_translated, out_epoch;

  for (genvar i = 0; i < OutDepth; i++) begin : g_out_fields
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the function, kind and epoch of a waiting request matter here
    sched_req_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    assign entry = sched_req_t'(out_entries[i]);
    assign out_func[i] = entry.func;
    assign out_translated[i] = !entry.marker && !entry.void_req;
    assign out_epoch[i] = entry.epoch;
  end

  always_comb begin
    old_busy_o = '0;
    busy_o = active_q | staged_q | pending_q | busy_q;
    for (int unsigned f = 0; f < NumFunc; f++) begin
      if (leaf_valid_q[f] && (leaf_epoch_q[f] != epoch_i[f])) old_busy_o[f] = 1'b1;
    end
    if (s1_q.valid && s1_q.op == OP_ISSUE && s1_q.epoch != epoch_i[s1_q.func]) begin
      old_busy_o[s1_q.func] = 1'b1;
    end
    if (s2_q.base.valid && s2_q.base.op == OP_ISSUE
        && s2_q.base.epoch != epoch_i[s2_q.base.func]) begin
      old_busy_o[s2_q.base.func] = 1'b1;
    end
    if (s3_q.base.valid && s3_q.base.op == OP_ISSUE
        && s3_q.base.epoch != epoch_i[s3_q.base.func]) begin
      old_busy_o[s3_q.base.func] = 1'b1;
    end
    for (int unsigned i = 0; i < OutDepth; i++) begin
      if (out_entry_valid[i]) begin
        busy_o[out_func[i]] = 1'b1;
        if (out_translated[i] && out_epoch[i] != epoch_i[out_func[i]]) begin
          old_busy_o[out_func[i]] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  `BSP_ASSERT(CtxOutRoom, out_push |-> out_ready)
  `BSP_ASSERT(CtxXlatRoom, xlat_push |-> xlat_in_ready)
  `BSP_ASSERT(CtxIssuedRoom, issued_push |-> issued_in_ready)
  `BSP_ASSERT(CtxFaultRoom, fault_push |-> fault_in_ready)
  // A pick may land in the cycle a teardown or an epoch flip starts. The gate and old_busy cover
  // that request.
  logic pick_ctx_ok;
  assign pick_ctx_ok = active_q[pick_func_i] && len_valid_q[pick_func_i]
                       && leaf_valid_q[pick_func_i] && !busy_q[pick_func_i]
                       && !pending_q[pick_func_i] && !fault_q[pick_func_i];
  `BSP_ASSERT(CtxPickReady, pick_valid_i |-> pick_ctx_ok && accept_o)
  `BSP_ASSERT(CtxWorkFree, work_valid_i |-> !staged_q[work_func])
  `BSP_ASSERT(CtxXlatStable, xlat_valid_o && !xlat_ready_i |=> $stable(xlat_o))
  `BSP_ASSERT(CtxReqStable, req_valid_o && !req_ready_i |=> $stable(req_o))
  `BSP_ASSERT(CtxRspExpected, xlat_rsp_valid_i |-> pending_q[rsp_func])
  `BSP_ASSERT(
      CtxIssueLength,
      s3_live && s3_q.base.op == OP_ISSUE |-> s3_q.len != '0 && 32'(s3_q.len) <= MaxReqBytes)
  `BSP_ASSERT(CtxIssueInDesc,
              s3_live && s3_q.base.op == OP_ISSUE |-> s3_q.remain_after < s3_q.desc.length)
  `BSP_ASSERT(
      CtxNo4kCross,
      s3_live && s3_q.base.op == OP_ISSUE |-> (13'(s3_q.host[11:0]) + 13'(s3_q.len)) <= 13'h1000)
  for (genvar f = 0; f < NumFunc; f++) begin : g_assert
    `BSP_ASSERT(CtxStagedHasActive, staged_q[f] |-> active_q[f])
    `BSP_ASSERT(CtxStaleIsPending, stale_q[f] |-> pending_q[f])
  end
`endif

endmodule
