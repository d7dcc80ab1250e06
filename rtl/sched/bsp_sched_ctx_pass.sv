// Context pass pipeline

`include "bsp_assert.svh"

module bsp_sched_ctx_pass
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
#(
    parameter bit D2h = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input func_mask_t               scrub_i,
    input func_sb_t   [NumFunc-1:0] func_sb_i,

    // Launch, with the context registers of the launched function
    input logic                      launch_i,
    input ctx_op_e                   launch_op_i,
    input func_t                     launch_func_i,
    input logic                      launch_epoch_i,
    input logic     [CtxOffsetW-1:0] launch_offset_i,
    input logic     [ ReqCountW-1:0] launch_count_i,
    input req_len_t                  launch_len_i,
    input logic     [ ReqLinesW-1:0] launch_lines_i,
    input status_e                   launch_status_i,

    // RAM data, one cycle after the launch
    input ctx_desc_t  desc_i,
    input xlat_leaf_t leaf_i,

    // Context state that gates and names a leaf request
    input func_mask_t leaf_ok_i,
    input func_mask_t pending_i,
    input func_mask_t gen_i,

    // Passes in flight, stage 1 first
    output logic    [CtxNumStage-1:0] stage_valid_o,
    output ctx_op_e [CtxNumStage-1:0] stage_op_o,
    output func_t   [CtxNumStage-1:0] stage_func_o,
    output logic    [CtxNumStage-1:0] stage_epoch_o,

    // Writeback into the context registers
    output logic                      wb_valid_o,
    output logic                      wb_live_o,
    output logic                      wb_finish_o,
    output ctx_op_e                   wb_op_o,
    output func_t                     wb_func_o,
    output logic     [CtxOffsetW-1:0] wb_offset_o,
    output logic     [ ReqCountW-1:0] wb_count_o,
    output req_len_t                  wb_first_len_o,
    output logic     [ ReqLinesW-1:0] wb_first_lines_o,
    output req_len_t                  wb_next_len_o,
    output logic     [ ReqLinesW-1:0] wb_next_lines_o,
    output logic                      wb_crossing_o,

    // Records toward the output queues
    output logic       out_push_o,
    output sched_req_t out_entry_o,
    output logic       issued_push_o,
    output issued_t    issued_entry_o,
    output logic       fault_push_o,
    output fault_t     fault_entry_o,
    output logic       xlat_push_o,
    output xlat_req_t  xlat_entry_o
);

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
    status_e status;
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
    dev_off_t dev;
    req_len_t len;
    logic [9:0] split;
    logic [DescLenW-1:0] remain_after;
    logic [CtxOffsetW-1:0] offset_after;
    logic [29:0] next_lo;
  } stage3_t;

  stage1_t s1_q;
  stage2_t s2_q;
  stage3_t s3_q;

  logic s3_live;
  func_t s3_func;
  req_len_t next_len;
  logic done;
  host_addr_t pa;

  // Capture context registers while the RAMs read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= launch_i;
      s1_q.op <= launch_op_i;
      s1_q.func <= launch_func_i;
      s1_q.kill <= scrub_i[launch_func_i];
      s1_q.epoch <= launch_epoch_i;
      s1_q.offset <= launch_offset_i;
      s1_q.count <= launch_count_i;
      s1_q.len <= launch_len_i;
      s1_q.lines <= launch_lines_i;
      s1_q.status <= launch_status_i;
    end
  end

  // Add the low address halves and the remainder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q.base <= s1_q;
      s2_q.base.kill <= s1_q.kill || scrub_i[s1_q.func];
      s2_q.desc <= desc_i;
      s2_q.leaf <= leaf_i;
      s2_q.host_lo <= {1'b0, desc_i.host_iova[31:0]} + {1'b0, s1_q.offset};
      s2_q.dev_lo <= {1'b0, desc_i.dev_off[31:0]} + {1'b0, s1_q.offset};
      s2_q.remain <= desc_i.length - s1_q.offset;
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
  logic [DevAddrW-32:0] s2_dev_hi;

  assign s2_dev_hi = {1'b0, s2_q.desc.dev_off[DevAddrW-1:32]} + (DevAddrW - 31)'(s2_q.dev_lo[32]);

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
      // Keep the mark past the device address width once the offset carries into it
      s3_q.dev <= {s2_q.desc.dev_off[DevAddrW] || s2_dev_hi[DevAddrW-32],
                   s2_dev_hi[DevAddrW-33:0], s2_q.dev_lo[31:0]};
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
  assign next_len = chunk(s3_q.remain_after, s3_q.next_lo[8:0], s3_q.split);
  assign done = (s3_q.remain_after == '0);

  always_comb begin
    unique case (s3_q.leaf.size)
      LEAF_4K: wb_crossing_o = (s3_q.next_lo[11:0] == '0);
      LEAF_2M: wb_crossing_o = (s3_q.next_lo[20:0] == '0);
      LEAF_1G: wb_crossing_o = (s3_q.next_lo[29:0] == '0);
      default: wb_crossing_o = 1'b0;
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

  // Hand the pass to writeback
  assign wb_valid_o = s3_q.base.valid;
  assign wb_live_o = s3_live;
  assign wb_finish_o = s3_live && ((s3_q.base.op == OP_ISSUE && done)
                                   || s3_q.base.op == OP_DISCARD || s3_q.base.op == OP_FAULT);
  assign wb_op_o = s3_q.base.op;
  assign wb_func_o = s3_func;
  assign wb_offset_o = s3_q.offset_after;
  assign wb_count_o = s3_q.base.count + ReqCountW'(1);
  assign wb_first_len_o = s3_q.len;
  assign wb_first_lines_o = line_count(s3_q.host[5:0], s3_q.len);
  assign wb_next_len_o = next_len;
  assign wb_next_lines_o = line_count(s3_q.next_lo[5:0], next_len);

  // Build the request or the end-of-descriptor record
  always_comb begin
    out_entry_o = '0;
    out_entry_o.func = s3_func;
    out_entry_o.qnum = s3_q.desc.qnum;
    out_entry_o.slot = s3_q.desc.slot;
    out_entry_o.epoch = s3_q.base.epoch;
    out_entry_o.xfunc = s3_q.leaf.func;
    out_entry_o.perm_ok = D2h ? s3_q.leaf.write : s3_q.leaf.read;
    out_entry_o.host_addr = pa;
    out_entry_o.dev_off = s3_q.dev;
    out_entry_o.len = s3_q.len;
    out_entry_o.lines = s3_q.base.lines;
    out_entry_o.status = ST_OK;
    out_entry_o.hdr = D2h ? '0 : mem_hdr(pa, 13'(s3_q.len), 1'b0, 8'h00);
    out_entry_o.void_req = !s3_live;
    out_push_o = 1'b0;
    unique case (s3_q.base.op)
      OP_ISSUE: begin
        out_push_o = s3_q.base.valid && (s3_live || !D2h);
        out_entry_o.last = done;
        out_entry_o.count = s3_q.base.count + ReqCountW'(1);
      end
      OP_DISCARD, OP_FAULT: begin
        out_push_o = !D2h && s3_live;
        out_entry_o.marker = 1'b1;
        out_entry_o.last = 1'b1;
        out_entry_o.count = s3_q.base.count;
        out_entry_o.status = (s3_q.base.op == OP_FAULT) ? ST_XLAT_FAULT : s3_q.base.status;
      end
      default: ;
    endcase
  end

  // Report the end of a write descriptor directly
  always_comb begin
    issued_push_o = 1'b0;
    issued_entry_o.slot = s3_q.desc.slot;
    issued_entry_o.count = s3_q.base.count;
    issued_entry_o.status = ST_OK;
    if (D2h && s3_live) begin
      unique case (s3_q.base.op)
        OP_ISSUE: begin
          issued_push_o = done;
          issued_entry_o.count = s3_q.base.count + ReqCountW'(1);
        end
        OP_DISCARD: begin
          issued_push_o = 1'b1;
          issued_entry_o.status = s3_q.base.status;
        end
        OP_FAULT: begin
          issued_push_o = 1'b1;
          issued_entry_o.status = ST_XLAT_FAULT;
        end
        default: ;
      endcase
    end
  end

  // Log a translation fault and ask for leaves
  assign fault_push_o = s3_live && (s3_q.base.op == OP_FAULT);
  assign fault_entry_o = '{func: s3_func, qnum: s3_q.desc.qnum, kind: FK_XLAT, addr: s3_q.host};
  assign xlat_push_o = s3_live && (s3_q.base.op == OP_PREP) && !leaf_ok_i[s3_func]
                       && !pending_i[s3_func];
  assign xlat_entry_o = '{
          func: s3_func,
          qnum: s3_q.desc.qnum,
          iova: s3_q.host,
          write: D2h,
          id: XlatIdW'({gen_i[s3_func], D2h, s3_func})
      };

  // Show the stages to the room count and the holdings report
  assign stage_valid_o = {s3_q.base.valid, s2_q.base.valid, s1_q.valid};
  assign stage_op_o = {s3_q.base.op, s2_q.base.op, s1_q.op};
  assign stage_func_o = {s3_q.base.func, s2_q.base.func, s1_q.func};
  assign stage_epoch_o = {s3_q.base.epoch, s2_q.base.epoch, s1_q.epoch};

`ifndef SYNTHESIS
  `BSP_ASSERT(
      CtxIssueLength,
      s3_live && s3_q.base.op == OP_ISSUE |-> s3_q.len != '0 && 32'(s3_q.len) <= MaxReqBytes)
  `BSP_ASSERT(CtxIssueInDesc,
              s3_live && s3_q.base.op == OP_ISSUE |-> s3_q.remain_after < s3_q.desc.length)
  `BSP_ASSERT(
      CtxNo4kCross,
      s3_live && s3_q.base.op == OP_ISSUE |-> (13'(s3_q.host[11:0]) + 13'(s3_q.len)) <= 13'h1000)
`endif

endmodule
