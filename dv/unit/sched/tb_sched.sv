// Scheduler unit testbench

`timescale 1ns / 1ps

module tb_sched;

  import bsp_pkg::*;
  import sched_tb_pkg::*;

  localparam int unsigned CtxW = FuncW + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Design under test

  logic init_done;
  logic reg_valid, reg_ack;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  func_mask_t func_enabled, func_bme, func_teardown, func_scrub, epoch;
  func_sb_t [NumFunc-1:0] func_sb;
  logic work_valid, work_ready;
  work_t work;
  logic [NumCtx-1:0] stage_free;
  logic issued_valid;
  issued_t issued;
  logic h2d_done_valid, d2h_done_valid, h2d_fail_valid;
  req_done_t h2d_done, d2h_done;
  qid_t h2d_fail_queue;
  status_e h2d_fail_status;
  logic [NumQueue-1:0] halted;
  logic xlat_req_valid, xlat_req_ready, xlat_rsp_valid;
  xlat_req_t xlat_req;
  xlat_rsp_t xlat_rsp;
  logic fetch_tag_valid, data_tag_valid;
  tag_t fetch_tag, data_tag;
  logic rd_issue_valid;
  rd_issue_t rd_issue;
  logic [1:0] release_valid;
  quota_release_t [1:0] release_entry;
  logic walk_valid, walk_ready;
  walk_req_t walk;
  logic fetch_valid, fetch_ready;
  fetch_req_t fetch;
  logic rec_hdr_valid, rec_hdr_ready, rec_drop, rec_data_valid, rec_data_ready;
  rq_hdr_t  rec_hdr;
  rq_beat_t rec_data;
  logic msi_hdr_valid, msi_hdr_ready, msi_drop, msi_data_valid, msi_data_ready;
  rq_hdr_t  msi_hdr;
  rq_beat_t msi_data;
  logic wr_req_valid, wr_req_ready;
  wr_req_t wr_req;
  logic wr_hdr_valid, wr_hdr_ready, wr_drop, wr_data_valid, wr_data_ready;
  rq_hdr_t  wr_hdr;
  rq_beat_t wr_data;
  logic rq_hdr_valid, rq_hdr_ready;
  hdr_t  rq_hdr;
  func_t rq_hdr_func;
  logic rq_data_valid, rq_data_ready, rq_data_last;
  data_t  rq_data;
  lanes_t rq_data_dw_en;
  func_mask_t old_busy, func_busy;
  logic   quota_overcommit;
  logic   fault_valid;
  fault_t fault;

  bsp_sched dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (init_done),
      .reg_valid_i       (reg_valid),
      .reg_req_i         (reg_req),
      .reg_ack_o         (reg_ack),
      .reg_rsp_o         (reg_rsp),
      .func_enabled_i    (func_enabled),
      .func_bme_i        (func_bme),
      .func_teardown_i   (func_teardown),
      .func_scrub_i      (func_scrub),
      .func_sb_i         (func_sb),
      .epoch_i           (epoch),
      .work_valid_i      (work_valid),
      .work_ready_o      (work_ready),
      .work_i            (work),
      .stage_free_o      (stage_free),
      .issued_valid_o    (issued_valid),
      .issued_o          (issued),
      .h2d_done_valid_i  (h2d_done_valid),
      .h2d_done_i        (h2d_done),
      .d2h_done_valid_i  (d2h_done_valid),
      .d2h_done_i        (d2h_done),
      .h2d_fail_valid_i  (h2d_fail_valid),
      .h2d_fail_queue_i  (h2d_fail_queue),
      .h2d_fail_status_i (h2d_fail_status),
      .halted_i          (halted),
      .xlat_req_valid_o  (xlat_req_valid),
      .xlat_req_ready_i  (xlat_req_ready),
      .xlat_req_o        (xlat_req),
      .xlat_rsp_valid_i  (xlat_rsp_valid),
      .xlat_rsp_i        (xlat_rsp),
      .fetch_tag_valid_i (fetch_tag_valid),
      .fetch_tag_i       (fetch_tag),
      .data_tag_valid_i  (data_tag_valid),
      .data_tag_i        (data_tag),
      .rd_issue_valid_o  (rd_issue_valid),
      .rd_issue_o        (rd_issue),
      .release_valid_i   (release_valid),
      .release_i         (release_entry),
      .walk_valid_i      (walk_valid),
      .walk_ready_o      (walk_ready),
      .walk_i            (walk),
      .fetch_valid_i     (fetch_valid),
      .fetch_ready_o     (fetch_ready),
      .fetch_i           (fetch),
      .rec_hdr_valid_i   (rec_hdr_valid),
      .rec_hdr_ready_o   (rec_hdr_ready),
      .rec_hdr_i         (rec_hdr),
      .rec_drop_o        (rec_drop),
      .rec_data_valid_i  (rec_data_valid),
      .rec_data_ready_o  (rec_data_ready),
      .rec_data_i        (rec_data),
      .msi_hdr_valid_i   (msi_hdr_valid),
      .msi_hdr_ready_o   (msi_hdr_ready),
      .msi_hdr_i         (msi_hdr),
      .msi_drop_o        (msi_drop),
      .msi_data_valid_i  (msi_data_valid),
      .msi_data_ready_o  (msi_data_ready),
      .msi_data_i        (msi_data),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_hdr_valid_i    (wr_hdr_valid),
      .wr_hdr_ready_o    (wr_hdr_ready),
      .wr_hdr_i          (wr_hdr),
      .wr_drop_o         (wr_drop),
      .wr_data_valid_i   (wr_data_valid),
      .wr_data_ready_o   (wr_data_ready),
      .wr_data_i         (wr_data),
      .rq_hdr_valid_o    (rq_hdr_valid),
      .rq_hdr_ready_i    (rq_hdr_ready),
      .rq_hdr_o          (rq_hdr),
      .rq_hdr_func_o     (rq_hdr_func),
      .rq_data_valid_o   (rq_data_valid),
      .rq_data_ready_i   (rq_data_ready),
      .rq_data_o         (rq_data),
      .rq_data_dw_en_o   (rq_data_dw_en),
      .rq_data_last_o    (rq_data_last),
      .old_busy_o        (old_busy),
      .func_busy_o       (func_busy),
      .quota_overcommit_o(quota_overcommit),
      .fault_valid_o     (fault_valid),
      .fault_o           (fault)
  );

  sched_xlat_bfm u_xlat (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(xlat_req_valid),
      .req_ready_o(xlat_req_ready),
      .req_i      (xlat_req),
      .rsp_valid_o(xlat_rsp_valid),
      .rsp_o      (xlat_rsp),
      .epoch_i    (epoch)
  );

  sched_tag_bfm u_tags (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fetch_tag_valid_o(fetch_tag_valid),
      .fetch_tag_o      (fetch_tag),
      .data_tag_valid_o (data_tag_valid),
      .data_tag_o       (data_tag),
      .rd_issue_valid_i (rd_issue_valid),
      .rd_issue_i       (rd_issue),
      .release_valid_o  (release_valid),
      .release_o        (release_entry)
  );

  sched_wr_bfm u_wr (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (wr_req_valid),
      .req_ready_o (wr_req_ready),
      .req_i       (wr_req),
      .hdr_valid_o (wr_hdr_valid),
      .hdr_ready_i (wr_hdr_ready),
      .hdr_o       (wr_hdr),
      .drop_i      (wr_drop),
      .data_valid_o(wr_data_valid),
      .data_ready_i(wr_data_ready),
      .data_o      (wr_data)
  );

  // Scoreboard state

  typedef enum int {
    KIND_RECORD,
    KIND_MSIX,
    KIND_WRITE
  } pay_kind_e;

  typedef struct {
    pay_kind_e kind;
    int beats;
  } pay_exp_t;

  typedef struct {
    rq_hdr_t hdr;
    int beats;
  } src_tlp_t;

  int errors;
  bit trace;
  longint unsigned cycle;
  int rq_hdr_pct = 100;
  int rq_data_pct = 100;

  // Descriptors and their requests
  work_t feed_q[NumCtx][$];
  exp_req_t exp_q[NumCtx][$];
  bit slot_live[NumSlot];
  bit slot_loose[NumSlot];
  bit slot_vanish[NumSlot];
  int slot_expected[NumSlot];
  int slot_observed[NumSlot];
  int slot_issued[NumSlot];
  longint unsigned slot_last_cycle[NumSlot];
  status_e slot_status[NumSlot];
  status_e slot_expect_status[NumSlot];
  int next_slot;

  // Other sources
  walk_req_t walk_feed[$];
  fetch_req_t fetch_feed[$];
  src_tlp_t rec_feed[$];
  src_tlp_t msi_feed[$];
  rq_beat_t rec_beats[$];
  rq_beat_t msi_beats[$];
  pay_exp_t pay_exp[$];
  int pay_beat;
  int rec_serial;
  int msi_serial;

  // Observations
  rq_src_e rq_order[$];
  rd_issue_t rd_issue_log[$];
  fault_t fault_log[$];
  longint unsigned read_bytes[NumFunc];
  longint unsigned write_bytes[NumFunc];
  longint unsigned first_read_cycle[NumFunc];
  int drops;
  int old_epoch_reads;

  function automatic int ctx_of(int func, int dir);
    return dir * NumFunc + func;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // Stimulus drivers

  int work_ctx;

  // Present one descriptor at a time to a context with a free staged place
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid <= #0.2 1'b0;
      work <= #0.2 '0;
      work_ctx = 0;
    end else begin
      int popped;
      bit holding;
      popped  = -1;
      holding = work_valid;
      if (work_valid && work_ready) begin
        void'(feed_q[work_ctx].pop_front());
        popped  = work_ctx;
        holding = 1'b0;
      end
      if (!holding) begin
        int ready_ctx[$];
        ready_ctx.delete();
        for (int c = 0; c < NumCtx; c++) begin
          if (feed_q[c].size() != 0 && stage_free[c] && c != popped) ready_ctx.push_back(c);
        end
        if (ready_ctx.size() != 0) begin
          work_ctx = ready_ctx[$urandom_range(ready_ctx.size()-1)];
          work_valid <= #0.2 1'b1;
          work <= #0.2 feed_q[work_ctx][0];
        end else begin
          work_valid <= #0.2 1'b0;
        end
      end
    end
  end

  // Walk, fetch, record and MSI-X sources hold each request until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid <= #0.2 1'b0;
      fetch_valid <= #0.2 1'b0;
      rec_hdr_valid <= #0.2 1'b0;
      msi_hdr_valid <= #0.2 1'b0;
      rec_data_valid <= #0.2 1'b0;
      msi_data_valid <= #0.2 1'b0;
      walk <= #0.2 '0;
      fetch <= #0.2 '0;
      rec_hdr <= #0.2 '0;
      msi_hdr <= #0.2 '0;
      rec_data <= #0.2 '0;
      msi_data <= #0.2 '0;
    end else begin
      if (walk_valid && walk_ready) void'(walk_feed.pop_front());
      walk_valid <= #0.2 (walk_feed.size() != 0);
      if (walk_feed.size() != 0) walk <= #0.2 walk_feed[0];

      if (fetch_valid && fetch_ready) void'(fetch_feed.pop_front());
      fetch_valid <= #0.2 (fetch_feed.size() != 0);
      if (fetch_feed.size() != 0) fetch <= #0.2 fetch_feed[0];

      if (rec_hdr_valid && rec_hdr_ready) begin
        src_tlp_t tlp;
        tlp = rec_feed.pop_front();
        if (!rec_drop) begin
          for (int b = 0; b < tlp.beats; b++) begin
            rec_beats.push_back('{data: {16'h5245, 16'(rec_serial), 16'(b), 464'(0)}, dw_en: '1,
                                last: (b == tlp.beats - 1)});
          end
          rec_serial++;
        end
      end
      rec_hdr_valid <= #0.2 (rec_feed.size() != 0);
      if (rec_feed.size() != 0) rec_hdr <= #0.2 rec_feed[0].hdr;

      if (msi_hdr_valid && msi_hdr_ready) begin
        src_tlp_t tlp;
        tlp = msi_feed.pop_front();
        if (!msi_drop) begin
          for (int b = 0; b < tlp.beats; b++) begin
            msi_beats.push_back('{data: {16'h4d53, 16'(msi_serial), 16'(b), 464'(0)}, dw_en: '1,
                                last: (b == tlp.beats - 1)});
          end
          msi_serial++;
        end
      end
      msi_hdr_valid <= #0.2 (msi_feed.size() != 0);
      if (msi_feed.size() != 0) msi_hdr <= #0.2 msi_feed[0].hdr;

      if (rec_data_valid && rec_data_ready) void'(rec_beats.pop_front());
      rec_data_valid <= #0.2 (rec_beats.size() != 0);
      if (rec_beats.size() != 0) rec_data <= #0.2 rec_beats[0];

      if (msi_data_valid && msi_data_ready) void'(msi_beats.pop_front());
      msi_data_valid <= #0.2 (msi_beats.size() != 0);
      if (msi_beats.size() != 0) msi_data <= #0.2 msi_beats[0];
    end
  end

  // RQ backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_hdr_ready  <= #0.2 1'b0;
      rq_data_ready <= #0.2 1'b0;
    end else begin
      rq_hdr_ready  <= #0.2 ($urandom_range(99) < rq_hdr_pct);
      rq_data_ready <= #0.2 ($urandom_range(99) < rq_data_pct);
    end
  end

  // Checkers

  // Match one observed request against the next expected one of its context
  task automatic check_request(int ctx, int slot, host_addr_t pa, longint unsigned dev, int len,
                               string what);
    while (exp_q[ctx].size() != 0 && exp_q[ctx][0].slot != slot
           && slot_loose[exp_q[ctx][0].slot]) begin
      void'(exp_q[ctx].pop_front());
    end
    if (exp_q[ctx].size() == 0) begin
      fail($sformatf(
           "%s ctx %0d slot %0d: unexpected request pa %h len %0d", what, ctx, slot, pa, len));
    end else begin
      exp_req_t exp;
      exp = exp_q[ctx].pop_front();
      if (exp.slot != slot || exp.pa != pa || exp.dev != dev || exp.len != len) begin
        fail($sformatf(
             {
               "%s ctx %0d: got slot %0d pa %h dev %h len %0d, ",
               "expected slot %0d pa %h dev %h len %0d"
             },
             what,
             ctx,
             slot,
             pa,
             dev,
             len,
             exp.slot,
             exp.pa,
             exp.dev,
             exp.len
             ));
      end
    end
    if (slot < NumSlot) slot_observed[slot]++;
    if (slot < NumSlot) slot_last_cycle[slot] = cycle;
  endtask

  // Header waiting on RQ
  bit rq_waiting;
  bit rq_offer_ok;
  hdr_t rq_held_hdr;
  func_t rq_held_func;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      pay_exp.delete();
      pay_beat = 0;
      rq_waiting = 0;
    end else begin
      cycle <= cycle + 1;

      // Headers stay on RQ until taken
      if (rq_waiting && (!rq_hdr_valid || rq_hdr != rq_held_hdr || rq_hdr_func != rq_held_func))
        fail($sformatf("RQ header of function %0d changed while it waited", rq_held_func));
      if (rq_hdr_valid && !rq_waiting) begin
        rq_offer_ok = func_bme[rq_hdr_func] && !func_teardown[rq_hdr_func];
      end
      rq_waiting = rq_hdr_valid && !rq_hdr_ready;
      rq_held_hdr = rq_hdr;
      rq_held_func = rq_hdr_func;

      // Headers leaving on RQ, gated when first offered
      if (rq_hdr_valid && rq_hdr_ready) begin
        if (!rq_offer_ok) begin
          fail($sformatf(
               "header of function %0d offered without bus master or in teardown", rq_hdr_func));
        end
        if (walk_ready) rq_order.push_back(RQ_WALK);
        else if (fetch_ready) rq_order.push_back(RQ_FETCH);
        else if (rec_hdr_ready) begin
          rq_order.push_back(RQ_RECORD);
          pay_exp.push_back('{kind: KIND_RECORD, beats: int'(rec_hdr.beats)});
        end else if (msi_hdr_ready) begin
          rq_order.push_back(RQ_MSIX);
          pay_exp.push_back('{kind: KIND_MSIX, beats: int'(msi_hdr.beats)});
        end else if (wr_hdr_ready) begin
          rq_order.push_back(RQ_WRITE);
          if (wr_hdr.beats != 0)
            pay_exp.push_back('{kind: KIND_WRITE, beats: int'(wr_hdr.beats)});
        end else begin
          rq_order.push_back(RQ_READ);
        end
        if (!rd_issue_valid && !rec_hdr_ready && !msi_hdr_ready && !wr_hdr_ready) begin
          fail("read header left without rd_issue");
        end
      end
      if (rd_issue_valid && !(rq_hdr_valid && rq_hdr_ready))
        fail("rd_issue without an accepted header");

      // Data reads
      if (rd_issue_valid) begin
        rd_issue_log.push_back(rd_issue);
        if (rd_issue.tclass == TC_DATA) begin
          host_addr_t pa;
          mem_hdr_t   fields;
          fields = mem_hdr_t'(rq_hdr);
          pa = mem_hdr_addr(rq_hdr);
          for (int b = 3; b >= 0; b--) if (fields.first_be[b]) pa[1:0] = 2'(b);
          if (rq_hdr != mem_hdr(pa, 13'(rd_issue.len), 1'b0, 8'(rd_issue.tag))) begin
            fail($sformatf("read header of tag %0d does not match its request", rd_issue.tag));
          end
          if (pa[11:0] != rd_issue.host_lo)
            fail("rd_issue host_lo differs from the header address");
          if (rq_hdr_func != rd_issue.func) fail("rq_hdr_func differs from rd_issue func");
          if (rd_issue.epoch != epoch[rd_issue.func]) begin
            old_epoch_reads++;
            if (!old_busy[rd_issue.func]) fail("read of an old epoch left while old_busy was low");
          end
          check_request(ctx_of(int'(rd_issue.func), 0), int'(rd_issue.owner), pa,
                        longint'(rd_issue.dev_off), int'(rd_issue.len), "read");
          read_bytes[rd_issue.func] += longint'(rd_issue.len);
          if (first_read_cycle[rd_issue.func] == 0) first_read_cycle[rd_issue.func] = cycle;
        end
      end

      // Writes handed to staging
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.xfunc != wr_req.func || !wr_req.write_ok)
          fail("write request without its own write permission");
        check_request(ctx_of(int'(wr_req.func), 1), int'(wr_req.slot), wr_req.host_addr,
                      longint'(wr_req.dev_off), int'(wr_req.len), "write");
        write_bytes[wr_req.func] += longint'(wr_req.len);
      end

      // Payload beats
      if (rq_data_valid && rq_data_ready) begin
        if (pay_exp.size() == 0) begin
          fail("payload beat without a header");
        end else begin
          logic [15:0] mark;
          logic [15:0] index;
          mark  = rq_data[511:496];
          index = rq_data[479:464];
          if ((pay_exp[0].kind == KIND_RECORD && mark != 16'h5245)
              || (pay_exp[0].kind == KIND_MSIX && mark != 16'h4d53)
              || (pay_exp[0].kind == KIND_WRITE && mark != 16'h5752)) begin
            fail($sformatf("payload beat from the wrong source (%h)", mark));
          end
          if (int'(index) != pay_beat)
            fail($sformatf("payload beat %0d out of order (%0d)", index, pay_beat));
          if (rq_data_last != (pay_beat == pay_exp[0].beats - 1)) fail("rq_data_last misplaced");
          if (rq_data_last) begin
            void'(pay_exp.pop_front());
            pay_beat = 0;
          end else begin
            pay_beat++;
          end
        end
      end

      // Descriptor ends
      if (issued_valid) begin
        int slot;
        slot = int'(issued.slot);
        if (!slot_live[slot]) fail($sformatf("issued for slot %0d that holds no descriptor", slot));
        else if (slot_issued[slot] >= 0) fail($sformatf("second issued for slot %0d", slot));
        else begin
          slot_issued[slot] = int'(issued.count);
          slot_status[slot] = issued.status;
        end
      end

      if (fault_valid) fault_log.push_back(fault);

      // Print events when asked with +TRACE
      if (trace) begin
        if (xlat_req_valid && xlat_req_ready) begin
          $display("%0d lookup func %0d iova %h", cycle, xlat_req.func, xlat_req.iova);
        end
        if (xlat_rsp_valid) begin
          $display("%0d answer id %h retry %0d fault %0d", cycle, xlat_rsp.id, xlat_rsp.retry,
                   xlat_rsp.fault);
        end
        if (work_valid && work_ready) begin
          $display("%0d work func %0d dir %0d slot %0d len %0d", cycle, work.func, work.dir,
                   work.slot, work.length);
        end
        if (issued_valid) begin
          $display("%0d issued slot %0d count %0d %s", cycle, issued.slot, issued.count,
                   issued.status.name());
        end
      end
      if (rec_drop || msi_drop || wr_drop) drops++;
    end
  end

  // Test helpers

  // Step to just after a clock edge, so inputs never change on the edge itself
  task automatic step();
    @(posedge clk);
    #0.2;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) step();
  endtask

  task automatic clear_scoreboard();
    for (int c = 0; c < NumCtx; c++) begin
      feed_q[c].delete();
      exp_q[c].delete();
    end
    for (int s = 0; s < NumSlot; s++) begin
      slot_live[s] = 1'b0;
      slot_loose[s] = 1'b0;
      slot_vanish[s] = 1'b0;
      slot_expected[s] = 0;
      slot_observed[s] = 0;
      slot_issued[s] = -1;
      slot_last_cycle[s] = 0;
    end
    for (int f = 0; f < NumFunc; f++) begin
      read_bytes[f] = 0;
      write_bytes[f] = 0;
      first_read_cycle[f] = 0;
    end
    walk_feed.delete();
    fetch_feed.delete();
    rec_feed.delete();
    msi_feed.delete();
    rec_beats.delete();
    msi_beats.delete();
    rq_order.delete();
    rd_issue_log.delete();
    fault_log.delete();
    drops = 0;
    old_epoch_reads = 0;
    rec_serial = 0;
    msi_serial = 0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    reg_valid = 1'b0;
    reg_req = '0;
    func_enabled = '1;
    func_bme = '1;
    func_teardown = '0;
    func_scrub = '0;
    epoch = '0;
    h2d_done_valid = 1'b0;
    h2d_done = '0;
    d2h_done_valid = 1'b0;
    d2h_done = '0;
    h2d_fail_valid = 1'b0;
    h2d_fail_queue = '0;
    h2d_fail_status = ST_OK;
    halted = '0;
    for (int f = 0; f < NumFunc; f++) begin
      func_sb[f] = '0;
      func_sb[f].bme = 1'b1;
      func_sb[f].mps = 3'd1;
      func_sb[f].mrrs = 3'd2;
      u_xlat.map_mode[f] = MAP_4K;
      u_xlat.fault_lo[f] = '1;
      u_xlat.fault_hi[f] = '0;
    end
    u_xlat.ready_pct = 100;
    u_xlat.retry_pct = 0;
    u_xlat.min_latency = 2;
    u_xlat.max_latency = 20;
    u_tags.min_latency = 20;
    u_tags.max_latency = 60;
    u_tags.hold = 1'b0;
    for (int f = 0; f < NumFunc; f++) u_tags.func_hold[f] = 1'b0;
    u_wr.ready_pct = 100;
    u_wr.ready_every = 1;
    u_wr.depth = 8;
    u_wr.latency = 6;
    u_wr.data_pct = 100;
    rq_hdr_pct = 100;
    rq_data_pct = 100;
    clear_scoreboard();
    u_xlat.clear_counts();
    repeat (4) step();
    rst_n = 1'b1;
    while (!init_done) step();
  endtask

  // Queue a descriptor and the requests it should turn into
  task automatic add_desc(int func, int dir, host_addr_t iova, longint unsigned dev, int len,
                          bit loose = 1'b0);
    int slot, ctx, split, count;
    host_addr_t addr;
    longint unsigned offset;
    work_t w;
    status_e status;
    map_e mode;
    ctx  = ctx_of(func, dir);
    slot = next_slot;
    while (slot_live[slot]) slot = (slot + 1) % NumSlot;
    next_slot = (slot + 1) % NumSlot;
    mode = u_xlat.map_mode[func];
    split = split_of(dir == 0 ? func_sb[func].mrrs : func_sb[func].mps);
    addr = iova;
    offset = 0;
    count = 0;
    status = ST_OK;
    while (offset < longint'(len)) begin
      int room, n;
      room = split - int'(addr % host_addr_t'(split));
      n = (longint'(room) < longint'(len) - longint'(offset)) ? room
          : int'(longint'(len) - longint'(offset));
      if (addr >= u_xlat.fault_lo[func] && addr <= u_xlat.fault_hi[func]) begin
        status = ST_XLAT_FAULT;
        break;
      end
      exp_q[ctx].push_back('{slot: slot, pa: translate(func, addr, mode), dev: dev + offset,
                           len: n});
      addr += host_addr_t'(n);
      offset += longint'(n);
      count++;
    end
    slot_live[slot] = 1'b1;
    slot_loose[slot] = loose;
    slot_expected[slot] = count;
    slot_observed[slot] = 0;
    slot_issued[slot] = -1;
    slot_expect_status[slot] = status;
    w = '0;
    w.func = func_t'(func);
    w.qnum = queue_t'(slot);
    w.slot = slot_t'(slot);
    w.dir = (dir == 0) ? DIR_H2D : DIR_D2H;
    w.host_iova = iova;
    w.dev_off = dev_addr_t'(dev);
    w.length = DescLenW'(len);
    feed_q[ctx].push_back(w);
  endtask

  function automatic bit traffic_done();
    for (int c = 0; c < NumCtx; c++) if (feed_q[c].size() != 0) return 1'b0;
    for (int s = 0; s < NumSlot; s++)
    if (slot_live[s] && !slot_vanish[s] && slot_issued[s] < 0) return 1'b0;
    if (work_valid || func_busy != '0 || u_tags.outstanding() != 0) return 1'b0;
    if (u_wr.staged.size() != 0 || u_wr.beats.size() != 0 || pay_exp.size() != 0) return 1'b0;
    if (rec_feed.size() != 0 || msi_feed.size() != 0 || walk_feed.size() != 0) return 1'b0;
    if (fetch_feed.size() != 0 || rec_beats.size() != 0 || msi_beats.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Wait for every queued descriptor to end, then check what each one issued
  task automatic drain(int timeout = 200000);
    int waited;
    waited = 0;
    while (!traffic_done() && waited < timeout) begin
      step();
      waited++;
    end
    repeat (4) step();
    if (!traffic_done()) begin
      fail($sformatf(
           "traffic did not drain in %0d cycles (busy %h, tags out %0d)",
           timeout,
           func_busy,
           u_tags.outstanding()
           ));
      for (int f = 0; f < NumFunc; f++) begin
        if (func_busy[f]) begin
          $display("  function %0d: tags %0d lines %0d held shared %0d/%0d, ready %0d/%0d", f,
                   dut.u_quota.tag_used_q[f], dut.u_quota.line_used_q[f], dut.u_quota.tag_held_q[f],
                   dut.u_quota.line_held_q[f], dut.rd_ready[f], dut.wr_ready[f]);
        end
      end
      $display("  totals: tags %0d lines %0d, shared use %0d/%0d of %0d/%0d",
               dut.u_quota.tag_total_q, dut.u_quota.line_total_q, dut.u_quota.tag_shared_use_q,
               dut.u_quota.line_shared_use_q, dut.tag_shared, dut.line_shared);
      return;
    end
    for (int s = 0; s < NumSlot; s++) begin
      if (!slot_live[s]) continue;
      if (slot_vanish[s] && slot_issued[s] < 0) begin
        slot_live[s] = 1'b0;
        continue;
      end
      if (slot_issued[s] != slot_observed[s]) begin
        fail($sformatf(
             "slot %0d: issued count %0d but %0d requests left", s, slot_issued[s], slot_observed[s]
             ));
      end
      if (!slot_loose[s]) begin
        if (slot_issued[s] != slot_expected[s] || slot_status[s] != slot_expect_status[s]) begin
          fail($sformatf(
               "slot %0d: issued %0d %s, expected %0d %s",
               s,
               slot_issued[s],
               slot_status[s].name(),
               slot_expected[s],
               slot_expect_status[s].name()
               ));
        end
      end else if (slot_status[s] != ST_OK && slot_status[s] != ST_GATE_DROP
                   && slot_status[s] != slot_expect_status[s]) begin
        fail($sformatf("slot %0d: ended with %s", s, slot_status[s].name()));
      end else if (slot_status[s] == ST_OK && slot_issued[s] != slot_expected[s]) begin
        fail($sformatf(
             "slot %0d: ended OK after %0d of %0d requests", s, slot_issued[s], slot_expected[s]));
      end
      slot_live[s] = 1'b0;
    end
    for (int c = 0; c < NumCtx; c++) begin
      while (exp_q[c].size() != 0 && slot_loose[exp_q[c][0].slot]) void'(exp_q[c].pop_front());
      if (exp_q[c].size() != 0)
        fail($sformatf("ctx %0d: %0d expected requests never left", c, exp_q[c].size()));
      exp_q[c].delete();
    end
    if (u_tags.errors != 0) fail("tag model reported errors");
  endtask

  task automatic reg_access(bit write, func_t func, logic [5:0] word, logic [63:0] wdata,
                            logic [7:0] wstrb, output reg_rsp_t rsp, input bit mgmt = 1'b1,
                            input logic [RegAddrW-1:0] raw = '1);
    step();
    reg_valid <= #0.2 1'b1;
    reg_req.func <= #0.2 '0;
    reg_req.mgmt <= #0.2 mgmt;
    reg_req.addr <= #0.2 (raw != '1) ? raw : MgFuncBase + RegAddrW'(func) * RegAddrW'(MgFuncStride)
                    + RegAddrW'(word);
    reg_req.write <= #0.2 write;
    reg_req.wdata <= #0.2 wdata;
    reg_req.wstrb <= #0.2 wstrb;
    do step(); while (!reg_ack);
    rsp = reg_rsp;
    step();
    reg_valid <= #0.2 1'b0;
  endtask

  task automatic set_weight(int func, int weight);
    reg_rsp_t rsp;
    reg_access(1'b1, func_t'(func), MfWeight, 64'(weight), 8'h01, rsp);
  endtask

  task automatic set_tag_quota(int func, int min, int max);
    reg_rsp_t rsp;
    reg_access(1'b1, func_t'(func), MfWeight, {8'h0, 8'(max), 8'h0, 8'(min), 32'h0}, 8'hf0, rsp);
  endtask

  task automatic set_line_quota(int func, int min, int max);
    reg_rsp_t rsp;
    reg_access(1'b1, func_t'(func), MfLineQuota, {32'h0, 5'h0, 11'(max), 5'h0, 11'(min)}, 8'h0f,
               rsp);
  endtask

  function automatic rq_hdr_t write_hdr(int func, host_addr_t addr, int bytes, bit translated,
                                        int xfunc, bit perm_ok);
    rq_hdr_t h;
    h.hdr = mem_hdr(addr, 13'(bytes), 1'b1, 8'h00);
    h.func = func_t'(func);
    h.translated = translated;
    h.xfunc = func_t'(xfunc);
    h.perm_ok = perm_ok;
    h.epoch = epoch[func];
    h.beats = BeatCountW'(lines_of(addr, bytes));
    return h;
  endfunction

  // Tests

  task automatic test_regs();
    reg_rsp_t rsp;
    reg_access(1'b0, func_t'(5), MfWeight, '0, '0, rsp);
    if (rsp.err || rsp.rdata != {8'h0, 8'(NumDataTag), 8'h0, 8'd2, 24'h0, 8'd1}) begin
      fail($sformatf("reset weight and tag quota read %h", rsp.rdata));
    end
    reg_access(1'b0, func_t'(5), MfLineQuota, '0, '0, rsp);
    if (rsp.err || rsp.rdata != {32'h0, 5'h0, 11'(NumLine), 5'h0, 11'd8}) begin
      fail($sformatf("reset line quota read %h", rsp.rdata));
    end
    set_weight(5, 7);
    reg_access(1'b0, func_t'(5), MfWeight, '0, '0, rsp);
    if (rsp.rdata[7:0] != 8'd7) fail("weight write did not stick");
    set_weight(5, 0);
    reg_access(1'b0, func_t'(5), MfWeight, '0, '0, rsp);
    if (rsp.rdata[7:0] != 8'd1) fail("weight 0 does not read as 1");
    set_tag_quota(6, 3, 100);
    reg_access(1'b0, func_t'(6), MfWeight, '0, '0, rsp);
    if (rsp.rdata[39:32] != 8'd3 || rsp.rdata[55:48] != 8'd100 || rsp.rdata[7:0] != 8'd1) begin
      fail($sformatf("tag quota read %h", rsp.rdata));
    end
    set_line_quota(6, 5, 600);
    reg_access(1'b0, func_t'(6), MfLineQuota, '0, '0, rsp);
    if (rsp.rdata[10:0] != 11'd5 || rsp.rdata[26:16] != 11'd600)
      fail($sformatf("line quota read %h", rsp.rdata));
    reg_access(1'b0, func_t'(6), 6'h10, '0, '0, rsp);
    if (!rsp.err) fail("offset 0x10 of the function block did not answer with an error");
    reg_access(1'b1, func_t'(6), 6'h18, '1, '1, rsp);
    if (!rsp.err) fail("write to offset 0x18 did not answer with an error");
    reg_access(1'b0, func_t'(6), MfWeight, '0, '0, rsp, 1'b0);
    if (!rsp.err) fail("function BAR access did not answer with an error");
    reg_access(1'b0, '0, '0, '0, '0, rsp, 1'b1, 16'h0040);
    if (!rsp.err) fail("management offset 0x40 did not answer with an error");

    // Minimums past the total raise the overcommit bit
    if (quota_overcommit) fail("overcommit set at reset");
    set_tag_quota(0, 255, 255);
    wait_cycles(3);
    if (!quota_overcommit) fail("overcommit not set with minimums past the tag total");
    set_tag_quota(0, 2, NumDataTag);
    set_tag_quota(6, 2, NumDataTag);
    set_line_quota(6, 8, NumLine);
    wait_cycles(3);
    if (quota_overcommit) fail("overcommit stuck after restoring minimums");
  endtask

  task automatic test_h2d_basic();
    add_desc(0, 0, 64'h1000_0010, 48'h10_0000, 5000);
    add_desc(0, 0, 64'h2000_0ff0, 48'h20_0003, 100);
    add_desc(0, 0, 64'h2000_2000, 48'h20_1000, 4096);
    func_sb[1].mrrs = 3'd0;
    add_desc(1, 0, 64'h3000_0033, 48'h30_0000, 1000);
    func_sb[2].mrrs = 3'd1;
    add_desc(2, 0, 64'hff_fff0_0f00, 48'h40_0000, 777);
    add_desc(2, 0, 64'h0000_0001, 48'h00_0000, 1);
    drain();
  endtask

  task automatic test_d2h_basic();
    func_sb[3].mps = 3'd0;
    add_desc(3, 1, 64'h5000_0007, 48'h50_0000, 3000);
    add_desc(3, 1, 64'h5000_1000, 48'h50_1000, 128);
    func_sb[4].mps = 3'd2;
    add_desc(4, 1, 64'h6000_0e00, 48'h60_0000, 9000);
    func_sb[5].mps = 3'd5;
    add_desc(5, 1, 64'h7000_0100, 48'h70_0000, 2000);
    add_desc(4, 0, 64'h6100_0000, 48'h61_0000, 2048);
    drain();
  endtask

  task automatic random_traffic(int num_func, int num_desc, int max_len);
    int funcs[$];
    while (funcs.size() < num_func) begin
      int f;
      f = $urandom_range(NumFunc - 1);
      if (!(f inside {funcs})) funcs.push_back(f);
    end
    foreach (funcs[i]) begin
      func_sb[funcs[i]].mps = 3'($urandom_range(3));
      func_sb[funcs[i]].mrrs = 3'($urandom_range(5));
      u_xlat.map_mode[funcs[i]] = map_e'($urandom_range(3));
    end
    for (int d = 0; d < num_desc; d++) begin
      int f, dir, len;
      host_addr_t iova;
      f = funcs[$urandom_range(funcs.size()-1)];
      dir = $urandom_range(1);
      len = 1 + $urandom_range(max_len - 1);
      iova = {16'h0, 8'($urandom_range(255)), 8'($urandom_range(255)), $urandom()} &
          64'h0000_7fff_ffff_ffff;
      add_desc(f, dir, iova, {$urandom_range(65535), $urandom()} & 48'hffff_ffff_ffff, len);
    end
  endtask

  task automatic test_copy_random();
    rq_hdr_pct = 70;
    rq_data_pct = 80;
    u_xlat.ready_pct = 80;
    u_xlat.max_latency = 60;
    u_wr.ready_pct = 60;
    u_wr.data_pct = 80;
    u_tags.min_latency = 20;
    u_tags.max_latency = 300;
    random_traffic(16, 150, 12000);
    drain();
  endtask

  task automatic test_copy_many();
    rq_hdr_pct = 90;
    u_tags.min_latency = 100;
    u_tags.max_latency = 600;
    random_traffic(64, 300, 6000);
    drain(400000);
  endtask

  task automatic test_leaf_modes();
    u_xlat.map_mode[10] = MAP_2M;
    u_xlat.map_mode[11] = MAP_1G;
    u_xlat.map_mode[12] = MAP_BYPASS;
    u_xlat.map_mode[13] = MAP_4K;
    add_desc(10, 0, 64'h0000_0004_001f_f000, 48'h1000, 16384);
    add_desc(11, 1, 64'h0000_0007_3fff_fe00, 48'h2000, 4096);
    add_desc(12, 0, 64'h0000_1234_0000_0f00, 48'h3000, 8192);
    add_desc(13, 0, 64'h0000_0008_0000_0800, 48'h4000, 3 * 4096);
    drain();
    if (u_xlat.requests[10] != 2)
      fail($sformatf("2 MiB leaf crossing asked %0d times, expected 2", u_xlat.requests[10]));
    if (u_xlat.requests[11] != 2)
      fail($sformatf("1 GiB leaf crossing asked %0d times, expected 2", u_xlat.requests[11]));
    if (u_xlat.requests[12] != 1)
      fail($sformatf("bypass leaf asked %0d times, expected 1", u_xlat.requests[12]));
    if (u_xlat.requests[13] != 4)
      fail($sformatf("4 KiB pages asked %0d times, expected 4", u_xlat.requests[13]));
  endtask

  task automatic test_xlat_fault();
    bit seen;
    u_xlat.fault_lo[14] = 64'h0000_0009_0000_2000;
    u_xlat.fault_hi[14] = 64'h0000_0009_0000_2fff;
    u_xlat.fault_lo[15] = 64'h0000_000a_0000_0000;
    u_xlat.fault_hi[15] = 64'h0000_000a_0000_0fff;
    add_desc(14, 0, 64'h0000_0009_0000_0100, 48'h1000, 32768);
    add_desc(14, 0, 64'h0000_0009_0001_0000, 48'h9000, 4096);
    add_desc(15, 1, 64'h0000_000a_0000_0000, 48'h2000, 512);
    add_desc(15, 1, 64'h0000_000a_0001_0000, 48'h3000, 1024);
    drain();
    seen = 1'b0;
    foreach (fault_log[i]) begin
      if (fault_log[i].func == func_t'(14) && fault_log[i].kind == FK_XLAT
          && fault_log[i].addr == 64'h0000_0009_0000_2000)
        seen = 1'b1;
    end
    if (!seen) fail("translation fault of function 14 was not logged with its address");
  endtask

  task automatic test_xlat_retry();
    u_xlat.retry_pct   = 40;
    u_xlat.max_latency = 40;
    random_traffic(8, 60, 9000);
    drain();
    if (u_xlat.retries == 0) fail("no retry was exercised");
  endtask

  task automatic test_epoch_flip();
    int waited;
    u_tags.min_latency = 50;
    u_tags.max_latency = 80;
    rq_hdr_pct = 50;
    u_xlat.map_mode[16] = MAP_2M;
    u_xlat.map_mode[17] = MAP_2M;
    add_desc(16, 0, 64'h0000_0010_0000_0000, 48'h0, 262144);
    add_desc(17, 1, 64'h0000_0011_0000_0000, 48'h0, 131072);
    wait_cycles(400);
    u_xlat.clear_counts();
    epoch[16] = 1'b1;
    epoch[17] = 1'b1;
    #0.1;
    if (!old_busy[16] || !old_busy[17]) fail("old_busy did not rise at the epoch flip");
    waited = 0;
    while ((old_busy[16] || old_busy[17]) && waited < 3000) begin
      step();
      waited++;
    end
    if (old_busy[16] || old_busy[17]) fail("old_busy did not clear after the epoch flip");
    drain();
    if (u_xlat.requests[16] == 0 || u_xlat.requests[17] == 0)
      fail("contexts did not ask again after the flip");
  endtask

  task automatic test_teardown();
    int waited;
    u_tags.min_latency = 40;
    u_tags.max_latency = 100;
    rq_hdr_pct = 20;
    for (int i = 0; i < 3; i++) begin
      add_desc(18, 0, 64'h0000_0012_0000_0000 + 64'(i) * 64'h10_0000, 48'h0, 65536, 1'b1);
      add_desc(19, 1, 64'h0000_0013_0000_0000 + 64'(i) * 64'h10_0000, 48'h0, 65536, 1'b1);
      add_desc(20, 0, 64'h0000_0014_0000_0000 + 64'(i) * 64'h10_0000, 48'h0, 16384);
    end
    wait_cycles(300);
    rq_hdr_pct = 0;
    wait_cycles(40);
    func_teardown[18] = 1'b1;
    func_bme[18] = 1'b0;
    func_teardown[19] = 1'b1;
    wait_cycles(4);
    rq_hdr_pct = 20;
    waited = 0;
    while ((func_busy[18] || func_busy[19] || feed_q[18].size() != 0
            || feed_q[NumFunc + 19].size() != 0) && waited < 20000) begin
      step();
      waited++;
    end
    if (func_busy[18] || func_busy[19]) fail("function stayed busy in teardown");
    drain();
    begin
      int cut, gate_faults;
      cut = 0;
      gate_faults = 0;
      for (int s = 0; s < NumSlot; s++) if (slot_loose[s] && slot_status[s] == ST_GATE_DROP) cut++;
      foreach (fault_log[i])
      if (fault_log[i].kind == FK_GATE_DROP && fault_log[i].func == func_t'(18)) gate_faults++;
      if (cut < 4) fail($sformatf("only %0d descriptors were cut short by the teardown", cut));
      if (gate_faults == 0) fail("no read of function 18 reached the gate during its teardown");
      $display("  teardown cut %0d descriptors, %0d reads stopped at the gate", cut, gate_faults);
    end
    step();
    func_scrub[18] <= #0.2 1'b1;
    func_scrub[19] <= #0.2 1'b1;
    step();
    func_scrub[18] <= #0.2 1'b0;
    func_scrub[19] <= #0.2 1'b0;
    func_teardown[18] = 1'b0;
    func_teardown[19] = 1'b0;
    func_bme[18] = 1'b1;
    add_desc(18, 0, 64'h0000_0015_0000_0000, 48'h0, 4096);
    add_desc(19, 1, 64'h0000_0016_0000_0000, 48'h0, 4096);
    drain();
  endtask

  // Scrub functions while their passes and requests are in flight
  task automatic test_scrub();
    u_tags.min_latency = 30;
    u_tags.max_latency = 80;
    rq_hdr_pct = 30;
    for (int i = 0; i < 2; i++) begin
      add_desc(41, 0, 64'h0000_0029_0000_0000 + 64'(i) * 64'h10_0000, 48'h0, 65536, 1'b1);
      add_desc(42, 1, 64'h0000_002a_0000_0000 + 64'(i) * 64'h10_0000, 48'h0, 65536, 1'b1);
      add_desc(43, 0, 64'h0000_002b_0000_0000 + 64'(i) * 64'h10_0000, 48'h0, 16384);
    end
    for (int s = 0; s < NumSlot; s++) if (slot_live[s] && slot_loose[s]) slot_vanish[s] = 1'b1;
    wait_cycles(250);
    func_teardown[41] = 1'b1;
    func_bme[41] = 1'b0;
    func_teardown[42] = 1'b1;
    func_scrub[41] = 1'b1;
    func_scrub[42] = 1'b1;
    step();
    func_scrub[41] = 1'b0;
    func_scrub[42] = 1'b0;
    drain(40000);
    if (dut.u_quota.tag_used_q[41] != 0 || dut.u_quota.line_used_q[41] != 0) begin
      fail($sformatf(
           "function 41 still counts %0d tags and %0d lines after its scrub",
           dut.u_quota.tag_used_q[41],
           dut.u_quota.line_used_q[41]
           ));
    end
    func_teardown[41] = 1'b0;
    func_bme[41] = 1'b1;
    func_teardown[42] = 1'b0;
    rq_hdr_pct = 100;
    add_desc(41, 0, 64'h0000_0029_1000_0000, 48'h0, 8192);
    add_desc(42, 1, 64'h0000_002a_1000_0000, 48'h0, 8192);
    drain();
  endtask

  // Lookups of a function still held in the translation model
  function automatic int held_lookups(int func);
    int count = 0;
    foreach (u_xlat.pending[i]) if (int'(u_xlat.pending[i].req.func) == func) count++;
    return count;
  endfunction

  // Tear down functions whose translation requests stay unanswered
  task automatic test_teardown_xlat_held();
    int waited, long_read, long_write;
    longint unsigned setup;
    u_tags.min_latency = 20;
    u_tags.max_latency = 40;

    // Hold answers of function 23 in the lookup
    u_xlat.min_latency = 3000;
    u_xlat.max_latency = 3000;
    add_desc(23, 0, 64'h0000_0017_0000_0000, 48'h0, 8192, 1'b1);
    add_desc(23, 1, 64'h0000_0017_1000_0000, 48'h0, 8192, 1'b1);
    waited = 0;
    while (u_xlat.pending.size() < 2 && waited < 200) begin
      step();
      waited++;
    end
    if (u_xlat.pending.size() < 2) fail("lookups of function 23 were not accepted");

    // Hold requests of function 22 in front of the lookup
    u_xlat.ready_pct = 0;
    wait_cycles(2);
    add_desc(22, 0, 64'h0000_0016_0000_0000, 48'h0, 8192, 1'b1);
    add_desc(22, 1, 64'h0000_0016_1000_0000, 48'h0, 8192, 1'b1);
    for (int s = 0; s < NumSlot; s++) if (slot_live[s] && slot_loose[s]) slot_vanish[s] = 1'b1;
    waited = 0;
    while ((feed_q[22].size() != 0 || feed_q[NumFunc+22].size() != 0) && waited < 200) begin
      step();
      waited++;
    end
    wait_cycles(40);
    if (!func_busy[22] || !func_busy[23]) fail("functions 22 and 23 were idle before teardown");

    // Tear down both and check that busy falls with every answer held
    func_teardown[22] = 1'b1;
    func_teardown[23] = 1'b1;
    func_bme[22] = 1'b0;
    func_bme[23] = 1'b0;
    waited = 0;
    while ((func_busy[22] || func_busy[23]) && waited < 600) begin
      step();
      waited++;
    end
    if (func_busy[22] || func_busy[23]) begin
      fail("function stayed busy on an unanswered translation in teardown");
    end else begin
      $display("  busy fell %0d cycles into the teardown, %0d lookups held", waited,
               u_xlat.pending.size());
    end
    if (dut.u_rd_ctx.owed_q[22] == '0 || dut.u_rd_ctx.owed_q[23] == '0)
      fail("read contexts gave up their requests without waiting for the old answers");

    // Set both up again while the old lookups are outstanding
    func_scrub[22] <= #0.2 1'b1;
    func_scrub[23] <= #0.2 1'b1;
    step();
    func_scrub[22] <= #0.2 1'b0;
    func_scrub[23] <= #0.2 1'b0;
    func_teardown[22] = 1'b0;
    func_teardown[23] = 1'b0;
    func_bme[22] = 1'b1;
    func_bme[23] = 1'b1;
    u_xlat.map_mode[22] = MAP_2M;
    add_desc(22, 0, 64'h0000_0026_0000_0000, 48'h0, 4096);
    add_desc(22, 1, 64'h0000_0026_1000_0000, 48'h0, 4096);
    long_read = next_slot;
    add_desc(23, 0, 64'h0000_0027_0000_0000, 48'h0, 1 << 20);
    long_write = next_slot;
    add_desc(23, 1, 64'h0000_0027_1000_0000, 48'h0, 1 << 20);

    // Serve new lookups at once, so function 23 must run while its old answers are held
    setup = cycle;
    u_xlat.min_latency = 2;
    u_xlat.max_latency = 20;
    u_xlat.ready_pct   = 100;
    waited = 0;
    while ((read_bytes[23] == 0 || write_bytes[23] == 0) && waited < 1000) begin
      step();
      waited++;
    end
    if (read_bytes[23] == 0 || write_bytes[23] == 0) begin
      fail("function 23 issued nothing in 1000 cycles after its setup");
    end else begin
      $display("  function 23 issued both ways %0d cycles after its setup, %0d old lookups held",
               cycle - setup, held_lookups(23));
    end
    if (held_lookups(23) < 2) fail("the old lookups of function 23 were answered too early");

    // Let the old answers land during the new copies
    waited = 0;
    while (held_lookups(23) != 0 && waited < 4000) begin
      step();
      waited++;
    end
    if (slot_issued[long_read] >= 0 && slot_issued[long_write] >= 0)
      fail("the copies of function 23 ended before its old answers came back");
    drain();
  endtask

  task automatic test_gate_drop();
    int gate_faults;
    func_bme[21] = 1'b0;
    rec_feed.push_back('{hdr: write_hdr(21, 64'h1_0000, 16, 1'b1, 21, 1'b1), beats: 1});
    rec_feed.push_back('{hdr: write_hdr(22, 64'h2_0000, 16, 1'b1, 23, 1'b1), beats: 1});
    rec_feed.push_back('{hdr: write_hdr(22, 64'h3_0000, 16, 1'b1, 22, 1'b0), beats: 1});
    rec_feed.push_back('{hdr: write_hdr(22, 64'h4_0010, 16, 1'b1, 22, 1'b1), beats: 1});
    msi_feed.push_back('{hdr: write_hdr(21, 64'hfee0_0000, 4, 1'b0, 0, 1'b0), beats: 1});
    msi_feed.push_back('{hdr: write_hdr(22, 64'hfee0_0004, 4, 1'b0, 0, 1'b0), beats: 1});
    walk_feed.push_back('{walker: walker_t'(1), addr: 46'h12_3456});
    drain();
    gate_faults = 0;
    foreach (fault_log[i]) if (fault_log[i].kind == FK_GATE_DROP) gate_faults++;
    if (drops != 4) fail($sformatf("%0d headers dropped, expected 4", drops));
    if (gate_faults != 4) fail($sformatf("%0d gate faults, expected 4", gate_faults));
    if (rec_serial != 1 || msi_serial != 1) fail("the wrong records or messages were sent");
    // A walk waits while the PF has no bus mastering and leaves once it is back
    func_bme[0] = 1'b0;
    walk_feed.push_back('{walker: walker_t'(2), addr: 46'h12_3457});
    wait_cycles(200);
    if (rq_order.size() != 3) fail("a walk left while the PF had no bus mastering");
    func_bme[0] = 1'b1;
    drain();
    if (rq_order.size() != 4) fail($sformatf("%0d headers left, expected 4", rq_order.size()));
  endtask

  task automatic test_priority();
    rq_src_e expect_order[$];
    rq_hdr_pct = 0;
    add_desc(24, 0, 64'h0000_0018_0000_0000, 48'h0, 512);
    add_desc(25, 1, 64'h0000_0019_0000_0000, 48'h0, 256);
    wait_cycles(60);
    walk_feed.push_back('{walker: walker_t'(3), addr: 46'h00_0abc});
    fetch_feed.push_back('{func: func_t'(26), qnum: queue_t'(2), fetch_id: 5'(7), count: 4'd3,
                         addr: 64'h0000_0777_0000_0120, epoch: 1'b0, xfunc: func_t'(26),
                         read_ok: 1'b1});
    rec_feed.push_back('{hdr: write_hdr(27, 64'h5_0000, 16, 1'b1, 27, 1'b1), beats: 1});
    msi_feed.push_back('{hdr: write_hdr(27, 64'hfee0_0008, 4, 1'b0, 0, 1'b0), beats: 1});
    wait_cycles(10);
    rq_hdr_pct = 100;
    drain();
    // The header already waiting on RQ keeps its place, the rest leave by priority
    expect_order = '{RQ_WALK, RQ_FETCH, RQ_RECORD, RQ_MSIX};
    if (rq_order.size() != 6) fail($sformatf("%0d headers left, expected 6", rq_order.size()));
    else if (!(rq_order[0] inside {RQ_READ, RQ_WRITE}))
      fail("first header was not the waiting one");
    for (int i = 0; i < 4; i++) begin
      if (rq_order.size() <= i + 1 || rq_order[i+1] != expect_order[i]) begin
        fail($sformatf(
             "header %0d left from %s",
             i + 1,
             (rq_order.size() > i + 1) ? rq_order[i+1].name() : "nowhere"
             ));
      end
    end
    foreach (rd_issue_log[i]) begin
      if (rd_issue_log[i].tclass == TC_WALK) begin
        if (rd_issue_log[i].tag != tag_t'(3) || rd_issue_log[i].len != 10'd64
            || rd_issue_log[i].func != '0
            || rd_issue_log[i].host_lo != 12'hf00)
          fail("walk rd_issue fields are wrong");
      end
      if (rd_issue_log[i].tclass == TC_FETCH) begin
        if (rd_issue_log[i].owner != slot_t'(7) || rd_issue_log[i].len != 10'd96
            || rd_issue_log[i].func != func_t'(26)
            || rd_issue_log[i].host_lo != 12'h120 || 32'(rd_issue_log[i].tag) < NumWalkTag
            || 32'(rd_issue_log[i].tag) >= FirstDataTag)
          fail("fetch rd_issue fields are wrong");
      end
    end
  endtask

  // Reads and writes take turns on RQ, also with records leaving between them
  task automatic test_rq_alternate();
    rq_src_e last;
    int turns;
    int repeats;
    bit seen;
    for (int f = 0; f < 8; f++) begin
      add_desc(f, 0, 64'h0000_0100_0000_0000 + (64'(f) << 24), 48'(f) << 16, 16384);
      add_desc(f, 1, 64'h0000_0200_0000_0000 + (64'(f) << 24), 48'(f) << 16, 16384);
    end
    seen = 1'b0;
    turns = 0;
    repeats = 0;
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          rec_feed.push_back('{hdr: write_hdr(n % 8, 64'h5_0000 + (64'(n % 8) << 12), 16, 1'b1,
                                              n % 8, 1'b1), beats: 1});
          wait_cycles(5);
        end
      end
      begin
        // Check every read or write header that left while both kinds were waiting
        for (int c = 0; c < 2500; c++) begin
          @(posedge clk);
          #0.5;
          if (rq_hdr_valid && rq_hdr_ready && !walk_ready && !fetch_ready && !rec_hdr_ready
              && !msi_hdr_ready) begin
            rq_src_e now;
            now = wr_hdr_ready ? RQ_WRITE : RQ_READ;
            if (seen && dut.u_rq.cand[RQ_READ] && dut.u_rq.cand[RQ_WRITE]) begin
              turns++;
              if (now == last) repeats++;
            end
            last = now;
            seen = 1'b1;
          end
        end
      end
    join
    $display("  %0d read or write headers with both kinds waiting, %0d repeated the last kind",
             turns, repeats);
    if (turns < 50) fail("too few headers with reads and writes both waiting");
    if (repeats != 0) fail("reads and writes did not take turns");
    drain();
  endtask

  task automatic test_quota_max();
    set_tag_quota(28, 1, 2);
    set_line_quota(29, 4, 12);
    u_tags.min_latency = 200;
    u_tags.max_latency = 300;
    u_tags.clear_peaks();
    add_desc(28, 0, 64'h0000_001c_0000_0000, 48'h0, 32768);
    add_desc(29, 0, 64'h0000_001d_0000_0000, 48'h0, 32768);
    drain();
    if (u_tags.tags_peak[28] > 2)
      fail($sformatf("function 28 held %0d tags over its maximum 2", u_tags.tags_peak[28]));
    if (u_tags.lines_peak[29] > 12)
      fail($sformatf("function 29 held %0d lines over its maximum 12", u_tags.lines_peak[29]));
    if (u_tags.tags_peak[28] < 2) fail("function 28 never used its second tag");
    set_tag_quota(28, 2, NumDataTag);
    set_line_quota(29, 8, NumLine);
  endtask

  task automatic test_quota_min();
    longint unsigned start;
    u_tags.min_latency = 3000;
    u_tags.max_latency = 3000;
    for (int f = 32; f < 40; f++)
      add_desc(f, 0, 64'h0000_0020_0000_0000 + (64'(f) << 24), 48'h0, 1 << 20, 1'b1);
    wait_cycles(1500);
    if (u_tags.tags_total < int'(NumDataTag) - 2 * (int'(NumFunc) - 8) - 4
        && u_tags.lines_total < int'(NumLine) - 8 * (int'(NumFunc) - 8) - 32) begin
      fail($sformatf(
           "busy functions did not fill the shared pools (%0d tags, %0d lines)",
           u_tags.tags_total,
           u_tags.lines_total
           ));
    end
    start = cycle;
    add_desc(40, 0, 64'h0000_0030_0000_0000, 48'h0, 256);
    wait_cycles(200);
    if (first_read_cycle[40] == 0 || first_read_cycle[40] - start > 100) begin
      fail($sformatf(
           "function 40 within its minimum waited %0d cycles for its read",
           (first_read_cycle[40] == 0) ? 200 : first_read_cycle[40] - start
           ));
    end
    for (int f = 32; f < 40; f++) begin
      func_teardown[f] = 1'b1;
      func_bme[f] = 1'b0;
    end
    u_tags.min_latency = 20;
    u_tags.max_latency = 40;
    drain(40000);
    for (int f = 32; f < 40; f++) begin
      func_teardown[f] = 1'b0;
      func_bme[f] = 1'b1;
    end
  endtask

  // A MIN above MAX acts as MAX
  task automatic test_quota_min_above_max();
    set_tag_quota(30, 5, 2);
    set_line_quota(31, 25, 20);
    u_tags.min_latency = 200;
    u_tags.max_latency = 300;
    u_tags.clear_peaks();
    add_desc(30, 0, 64'h0000_001e_0000_0000, 48'h0, 32768);
    add_desc(31, 0, 64'h0000_001f_0000_0000, 48'h0, 32768);
    drain();
    $display("  peaks: function 30 %0d tags, function 31 %0d lines", u_tags.tags_peak[30],
             u_tags.lines_peak[31]);
    if (u_tags.tags_peak[30] > 2)
      fail($sformatf("function 30 held %0d tags over its maximum 2", u_tags.tags_peak[30]));
    if (u_tags.lines_peak[31] > 20)
      fail($sformatf("function 31 held %0d lines over its maximum 20", u_tags.lines_peak[31]));
  endtask

  // Step until every listed slot has issued or the limit has passed
  task automatic wait_issued(input int slots[$], input int limit, output int waited,
                             output bit ended);
    waited = 0;
    do begin
      step();
      waited++;
      ended = 1'b1;
      foreach (slots[i]) if (slot_issued[slots[i]] < 0) ended = 1'b0;
    end while (!ended && waited < limit);
  endtask

  // Functions whose next read can never be admitted wait without stopping the others
  task automatic test_quota_unreachable();
    int line_share, waited;
    int others[$];
    int busy_funcs[$] = '{1, 2, 3, 4, 5, 7};
    bit ended;

    // Empty both shared pools, leaving function 0 four lines and function 6 no tag
    line_share = int'(NumLine) - 4 - 8 * (int'(NumFunc) - 6);
    set_line_quota(0, 4, NumLine);
    for (int f = 1; f <= 5; f++)
      set_line_quota(f, line_share / 5 + ((f == 5) ? line_share % 5 : 0), NumLine);
    set_tag_quota(6, 0, NumDataTag);
    set_tag_quota(7, int'(NumDataTag) - 2 * (int'(NumFunc) - 2), NumDataTag);
    wait_cycles(4);
    $display("  shared pools: %0d tags, %0d lines, overcommit %0d", dut.tag_shared,
             dut.line_shared, quota_overcommit);
    if (dut.tag_shared != 0 || dut.line_shared != 0 || quota_overcommit)
      fail("the settings did not empty the shared pools without overcommit");

    // Queue reads that need more lines or tags than can ever be given, then normal ones
    add_desc(0, 0, 64'h0000_0100_0000_0010, 48'h0, 4096, 1'b1);
    add_desc(6, 0, 64'h0000_0106_0000_0000, 48'h0, 4096, 1'b1);
    for (int i = 0; i < 4; i++) begin
      foreach (busy_funcs[k]) begin
        others.push_back(next_slot);
        add_desc(busy_funcs[k], 0,
                 64'h0000_0200_0000_0000 + (64'(busy_funcs[k]) << 24) + 64'(i) * 64'h1_0010,
                 48'h0, 8192);
      end
    end

    // Wait for every other function to finish its copies
    wait_issued(others, 40000, waited, ended);
    $display("  other functions ended after %0d cycles", waited);
    if (!ended) fail("functions within their minimums stopped behind one that waits");
    if (first_read_cycle[0] != 0) fail("function 0 read past its minimum and the empty pool");
    if (first_read_cycle[6] != 0) fail("function 6 read without a minimum or shared tag");

    // Refill the pools so the waiting functions can end
    set_line_quota(1, 8, NumLine);
    set_tag_quota(7, 2, NumDataTag);
    drain();
  endtask

  // Functions within their minimums read beside one whose unanswered reads hold a shared pool
  task automatic quota_pool_stuck(bit tags);
    int kept[$];
    int waited;
    bit ended;

    // Shrink the line pool to 40 lines, or the tag pool to 6 tags
    if (tags) set_tag_quota(0, int'(NumDataTag) - 2 * (int'(NumFunc) - 1) - 6, NumDataTag);
    else set_line_quota(0, int'(NumLine) - 8 * (int'(NumFunc) - 1) - 40, NumLine);
    wait_cycles(4);
    $display("  shared pools: %0d tags, %0d lines", dut.tag_shared, dut.line_shared);

    // Let function 1 fill the pool with reads that are not answered
    u_tags.func_hold[1] = 1'b1;
    if (tags) func_sb[1].mrrs = 3'd0;
    add_desc(1, 0, 64'h0000_0101_0000_0000, 48'h0, 65536);
    wait_cycles(2000);
    $display("  function 1 holds %0d tags and %0d lines", u_tags.tags_held[1],
             u_tags.lines_held[1]);
    if (tags ? (u_tags.tags_held[1] != 8) : (u_tags.lines_held[1] != 48))
      fail("function 1 did not take its minimum and the whole pool");

    // Copy 8 KiB on functions 2 and 3, every read within their minimums
    for (int f = 2; f <= 3; f++) begin
      for (int i = 0; i < 2; i++) begin
        kept.push_back(next_slot);
        add_desc(f, 0, 64'h0000_0200_0000_0000 + (64'(f) << 24) + 64'(i) * 64'h1000, 48'h0, 4096);
      end
    end
    wait_issued(kept, 20000, waited, ended);
    $display("  functions 2 and 3 ended after %0d cycles", waited);
    if (!ended || waited > 5000)
      fail("functions within their minimums stopped behind a read that waits for the pool");

    // Answer function 1 so that it ends
    u_tags.func_hold[1] = 1'b0;
    drain();
  endtask

  task automatic test_quota_pool_stuck_lines();
    quota_pool_stuck(1'b0);
  endtask

  task automatic test_quota_pool_stuck_tags();
    quota_pool_stuck(1'b1);
  endtask

  // A read that waits for the pool while another function keeps returning room to it gets the
  // room that frees
  task automatic test_quota_pool_waiter_served();
    longint unsigned arrival, small_start, large_bytes, small_bytes;
    set_line_quota(0, int'(NumLine) - 8 * (int'(NumFunc) - 1) - 40, NumLine);
    set_line_quota(1, 0, NumLine);
    set_line_quota(2, 0, NumLine);
    func_sb[2].mrrs = 3'd0;
    u_tags.min_latency = 200;
    u_tags.max_latency = 300;

    // Fill the pool with 128-byte reads, then ask for 512-byte ones
    add_desc(2, 0, 64'h0000_0102_0000_0000, 48'h0, 1 << 20, 1'b1);
    wait_cycles(2000);
    arrival = cycle;
    small_start = read_bytes[2];
    add_desc(1, 0, 64'h0000_0101_0000_0000, 48'h0, 1 << 20, 1'b1);
    wait_cycles(8000);
    large_bytes = read_bytes[1];
    small_bytes = read_bytes[2] - small_start;
    $display("  first 512-byte read %0d cycles after its descriptor, then %0d bytes beside %0d",
             (first_read_cycle[1] == 0) ? -1 : longint'(first_read_cycle[1] - arrival),
             large_bytes, small_bytes);
    if (first_read_cycle[1] == 0 || first_read_cycle[1] - arrival > 1000)
      fail("the 512-byte read waited longer than the reads holding the pool");
    if (large_bytes * 10 < (large_bytes + small_bytes) * 4)
      fail("the function with 512-byte reads lost its turns at the pool");

    // Stop both functions
    for (int f = 1; f <= 2; f++) begin
      func_teardown[f] = 1'b1;
      func_bme[f] = 1'b0;
    end
    u_tags.min_latency = 20;
    u_tags.max_latency = 40;
    drain(40000);
    for (int f = 1; f <= 2; f++) begin
      func_teardown[f] = 1'b0;
      func_bme[f] = 1'b1;
    end
  endtask

  task automatic wait_requests(int slot, int count);
    int waited;
    waited = 0;
    while (slot_observed[slot] < count && waited < 20000) begin
      step();
      waited++;
    end
    if (slot_observed[slot] < count) fail($sformatf("slot %0d issued no %0d requests", slot, count));
  endtask

  // Report one failed request of a slot, as the completion or staging unit would
  task automatic fail_request(int dir, int slot, status_e status);
    if (dir == 0) begin
      h2d_done_valid = 1'b1;
      h2d_done = '{slot: slot_t'(slot), status: status};
    end else begin
      d2h_done_valid = 1'b1;
      d2h_done = '{slot: slot_t'(slot), status: status};
    end
    step();
    h2d_done_valid = 1'b0;
    d2h_done_valid = 1'b0;
  endtask

  // Check that a stopped slot issued nothing once the pipeline after its notice had emptied
  task automatic check_quiet(int slot, longint unsigned notice, string what);
    $display("  %s: %0d requests, the last %0d cycles after the notice", what,
             slot_observed[slot], longint'(slot_last_cycle[slot]) - longint'(notice));
    if (slot_observed[slot] >= slot_expected[slot])
      fail($sformatf("%s: every request was issued after the notice", what));
    else if (slot_last_cycle[slot] > notice + 40)
      fail($sformatf("%s: a request left %0d cycles after the notice", what,
                     slot_last_cycle[slot] - notice));
  endtask

  // Name the queue of a failed read, as the completion intake does before the read's done
  task automatic fail_read_queue(int func, int qnum, status_e status);
    h2d_fail_valid = 1'b1;
    h2d_fail_queue = qid(func_t'(func), queue_t'(qnum));
    h2d_fail_status = status;
    step();
    h2d_fail_valid = 1'b0;
  endtask

  // A descriptor with a failed request issues no more, and the next one on its context runs
  task automatic test_fail_stop();
    int read_slot, write_slot;
    longint unsigned notice;

    // Start a long read and a long write, each with a short copy behind it
    u_tags.min_latency = 100;
    u_tags.max_latency = 200;
    read_slot = next_slot;
    add_desc(12, 0, 64'h0000_000c_0000_0000, 48'h0, 65536, 1'b1);
    add_desc(12, 0, 64'h0000_000c_1000_0000, 48'h1000, 3000);
    write_slot = next_slot;
    add_desc(13, 1, 64'h0000_000d_0000_0000, 48'h0, 65536, 1'b1);
    add_desc(13, 1, 64'h0000_000d_1000_0000, 48'h1000, 3000);
    wait_requests(read_slot, 3);
    wait_requests(write_slot, 3);

    // Fail one request of each
    notice = cycle;
    fail_request(0, read_slot, ST_CPL_UR);
    fail_request(1, write_slot, ST_AXI_ERR);
    wait_cycles(2000);
    check_quiet(read_slot, notice, "read after UR");
    check_quiet(write_slot, notice + 1, "write after AXI error");

    // Repeat the notices once the contexts have moved on
    if (slot_issued[read_slot] < 0 || slot_issued[write_slot] < 0)
      fail("a failed descriptor did not end");
    fail_request(0, read_slot, ST_TIMEOUT);
    fail_request(1, write_slot, ST_GATE_DROP);
    drain();
  endtask

  // Queue a descriptor on one queue of a function
  task automatic add_queue_desc(int func, int qnum, int dir, host_addr_t iova, longint unsigned dev,
                                int len, bit loose = 1'b1);
    add_desc(func, dir, iova, dev, len, loose);
    feed_q[ctx_of(func, dir)][$].qnum = queue_t'(qnum);
  endtask

  // Halt a queue for a while and let it run again
  task automatic bounce_halt(int qid);
    halted[qid] = 1'b1;
    wait_cycles(200);
    halted[qid] = 1'b0;
    step();
  endtask

  // A failure stops the descriptors behind the failed one in its queue and direction
  task automatic test_fail_queue_stop();
    int first, behind, later, other_dir, left, next;
    int writes_at_notice;
    longint unsigned notice;
    int qid;

    u_tags.min_latency = 100;
    u_tags.max_latency = 200;
    qid = 20 * int'(QueuesPerFunc) + 4;

    // Fail the active read while another read of its queue waits behind it
    first = next_slot;
    add_queue_desc(20, 4, 0, 64'h0000_0014_0000_0000, 48'h0, 65536);
    behind = next_slot;
    add_queue_desc(20, 4, 0, 64'h0000_0014_1000_0000, 48'h10000, 65536);
    other_dir = next_slot;
    add_queue_desc(20, 4, 1, 64'h0000_0014_2000_0000, 48'h20000, 262144);
    wait_requests(first, 3);
    wait_requests(other_dir, 3);
    notice = cycle;
    writes_at_notice = slot_observed[other_dir];
    fail_request(0, first, ST_CPL_UR);

    // Hand over one more read of the queue after the notice
    later = next_slot;
    add_queue_desc(20, 4, 0, 64'h0000_0014_3000_0000, 48'h30000, 4096);
    wait_cycles(2000);
    check_quiet(first, notice, "failed read");
    if (slot_observed[behind] != 0 || slot_observed[later] != 0)
      fail($sformatf("reads behind the failed one issued %0d and %0d requests",
                     slot_observed[behind], slot_observed[later]));
    if (slot_issued[behind] < 0 || slot_issued[later] < 0)
      fail("a read behind the failed one did not end");
    $display("  the write of the same queue issued %0d requests after the notice",
             slot_observed[other_dir] - writes_at_notice);
    if (slot_observed[other_dir] < writes_at_notice + 10)
      fail("the write of the failed queue stopped at the read notice");

    // Halt and restart the queue, then check that it runs in full
    bounce_halt(qid);
    next = next_slot;
    add_queue_desc(20, 4, 0, 64'h0000_0014_4000_0000, 48'h40000, 8192, 1'b0);
    wait_cycles(2000);
    if (slot_issued[next] != slot_expected[next])
      fail("a read of the restarted queue did not run in full");

    // Fail a write that already left its context while another write of the queue issues
    left = next_slot;
    add_queue_desc(20, 4, 1, 64'h0000_0014_5000_0000, 48'h50000, 1024);
    behind = next_slot;
    add_queue_desc(20, 4, 1, 64'h0000_0014_6000_0000, 48'h60000, 65536);
    while ((slot_issued[left] < 0 || slot_observed[behind] < 3) && cycle < notice + 40000) step();
    if (slot_issued[left] < 0) fail("the short write did not end");
    notice = cycle;
    fail_request(1, left, ST_AXI_ERR);
    wait_cycles(2000);
    check_quiet(behind, notice, "write behind a failed one that had left");

    bounce_halt(qid);
    drain();
  endtask

  // A failed read named by its queue stops that queue's reads before the read's done comes
  task automatic test_read_fail_queue_stop();
    int first, behind, later, other_queue, write;
    int writes_at_notice;
    longint unsigned notice;

    // Start a read of queue 6 with another behind it, and a write of the same queue
    u_tags.min_latency = 100;
    u_tags.max_latency = 200;
    first = next_slot;
    add_queue_desc(21, 6, 0, 64'h0000_0015_0000_0000, 48'h0, 65536);
    behind = next_slot;
    add_queue_desc(21, 6, 0, 64'h0000_0015_1000_0000, 48'h10000, 65536);
    write = next_slot;
    add_queue_desc(21, 6, 1, 64'h0000_0015_2000_0000, 48'h20000, 262144);
    wait_requests(first, 3);
    wait_requests(write, 3);

    // Name the queue, then hand over one more read of it and one of queue 7
    notice = cycle;
    writes_at_notice = slot_observed[write];
    fail_read_queue(21, 6, ST_CPL_CA);
    later = next_slot;
    add_queue_desc(21, 6, 0, 64'h0000_0015_3000_0000, 48'h30000, 4096);
    other_queue = next_slot;
    add_queue_desc(21, 7, 0, 64'h0000_0015_4000_0000, 48'h40000, 8192, 1'b0);
    wait_cycles(2000);

    // Check the stopped reads, the write and the other queue
    check_quiet(first, notice, "read of the named queue");
    if (slot_observed[behind] != 0 || slot_observed[later] != 0)
      fail($sformatf("reads behind the named one issued %0d and %0d requests",
                     slot_observed[behind], slot_observed[later]));
    if (slot_issued[first] < 0 || slot_issued[behind] < 0 || slot_issued[later] < 0)
      fail("a stopped read did not end");

    // Reads held at the notice end with its status, and a later one with ST_GATE_DROP
    $display("  stopped reads ended with %s, %s and %s", slot_status[first].name(),
             slot_status[behind].name(), slot_status[later].name());
    if (slot_status[first] != ST_CPL_CA || slot_status[behind] != ST_CPL_CA
        || slot_status[later] != ST_GATE_DROP)
      fail("a stopped read ended with the wrong status");
    slot_expect_status[first] = ST_CPL_CA;
    slot_expect_status[behind] = ST_CPL_CA;
    if (slot_issued[other_queue] != slot_expected[other_queue])
      fail("the read of another queue of the function did not run in full");
    $display("  the write of the same queue issued %0d requests after the notice",
             slot_observed[write] - writes_at_notice);
    if (slot_observed[write] < writes_at_notice + 10)
      fail("the write of the named queue stopped at the read notice");

    bounce_halt(21 * int'(QueuesPerFunc) + 6);
    drain();
  endtask

  // Descriptors of a halted queue issue no more and end, other queues go on
  task automatic test_halt_stop();
    int first_slot, second_slot;
    longint unsigned notice;
    int qid;

    // Queue two long reads on queue 3 of function 14 and a short one on queue 5
    u_tags.min_latency = 100;
    u_tags.max_latency = 200;
    qid = 14 * int'(QueuesPerFunc) + 3;
    first_slot = next_slot;
    add_desc(14, 0, 64'h0000_000e_0000_0000, 48'h0, 65536, 1'b1);
    feed_q[ctx_of(14, 0)][$].qnum = queue_t'(3);
    second_slot = next_slot;
    add_desc(14, 0, 64'h0000_000e_1000_0000, 48'h10000, 65536, 1'b1);
    feed_q[ctx_of(14, 0)][$].qnum = queue_t'(3);
    add_desc(14, 0, 64'h0000_000e_2000_0000, 48'h20000, 3000);
    feed_q[ctx_of(14, 0)][$].qnum = queue_t'(5);
    wait_requests(first_slot, 3);

    // Halt the queue while the second read waits behind the first
    notice = cycle;
    halted[qid] = 1'b1;
    wait_cycles(2000);
    check_quiet(first_slot, notice, "read of the halted queue");
    if (slot_observed[second_slot] != 0)
      fail($sformatf("discarded read issued %0d requests", slot_observed[second_slot]));
    if (slot_issued[first_slot] < 0 || slot_issued[second_slot] < 0)
      fail("a discarded descriptor did not end");
    halted[qid] = 1'b0;
    drain();
  endtask

  // Measure shares of backlogged functions with weights 1 to 8, with records charged to writes
  task automatic measure_shares(int dir, string what, int mps = 2, int record_every = 0);
    longint unsigned bytes[8];
    longint unsigned total;
    int records;
    for (int f = 0; f < 8; f++) set_weight(f, f + 1);
    for (int f = 0; f < 8; f++) begin
      func_sb[f].mps = 3'(mps);
      func_sb[f].mrrs = 3'd2;
      u_xlat.map_mode[f] = MAP_2M;
      add_desc(f, dir, 64'h0000_0040_0000_0000 + (64'(f) << 28), 48'h0, 8 << 20, 1'b1);
    end
    wait_cycles(3000);
    for (int f = 0; f < 8; f++) bytes[f] = (dir == 0) ? read_bytes[f] : write_bytes[f];
    records = 0;
    if (record_every > 0) begin
      // Send one 16-byte record per function in every period
      for (int n = 0; n < 65536 / record_every; n++) begin
        for (int f = 0; f < 8; f++) begin
          rec_feed.push_back('{hdr: write_hdr(f, 64'h5_0000 + (64'(f) << 12), 16, 1'b1, f, 1'b1),
                             beats: 1});
        end
        records++;
        wait_cycles(record_every);
      end
      $display("  %0d records per function sent during the window", records);
    end else begin
      wait_cycles(65536);
    end
    total = 0;
    for (int f = 0; f < 8; f++) begin
      bytes[f] = ((dir == 0) ? read_bytes[f] : write_bytes[f]) - bytes[f] + 16 * records;
      total += bytes[f];
    end
    for (int f = 0; f < 8; f++) begin
      real share, target;
      share  = real'(bytes[f]) / real'(total);
      target = real'(f + 1) / 36.0;
      $display("  %s function %0d weight %0d: %0d bytes, share %0.4f, target %0.4f", what, f,
               f + 1, bytes[f], share, target);
      if (share < target * 0.95 || share > target * 1.05)
        fail($sformatf("%s share of function %0d off by more than 5%%", what, f));
    end
    for (int f = 0; f < 8; f++) begin
      func_teardown[f] = 1'b1;
      func_bme[f] = 1'b0;
    end
    u_tags.min_latency = 20;
    u_tags.max_latency = 40;
    drain(100000);
    for (int f = 0; f < 8; f++) begin
      func_teardown[f] = 1'b0;
      func_bme[f] = 1'b1;
      set_weight(f, 1);
    end
  endtask

  // Measure shares of backlogged functions with weights 1 to 8 while every 4 KiB page of their
  // copies waits for a lookup of its own
  task automatic measure_walk_shares(int dir, string what, int funcs, int walk_min, int walk_max,
                                     int length);
    longint unsigned bytes[NumFunc];
    longint unsigned total;
    int weight_sum;
    real worst;
    weight_sum = 0;
    for (int f = 0; f < funcs; f++) begin
      set_weight(f, 1 + f % 8);
      set_tag_quota(f, 1, 216);
      set_line_quota(f, 4, 1024);
      weight_sum += 1 + f % 8;
      func_sb[f].mps = 3'd1;
      func_sb[f].mrrs = 3'd2;
      u_xlat.map_mode[f] = MAP_4K;
      add_desc(f, dir, 64'h0000_0040_0000_0000 + (64'(f) << 30), 48'h0, length, 1'b1);
    end
    u_xlat.min_latency = walk_min;
    u_xlat.max_latency = walk_max;
    wait_cycles(20000);
    for (int f = 0; f < funcs; f++) bytes[f] = (dir == 0) ? read_bytes[f] : write_bytes[f];
    wait_cycles(65536);
    total = 0;
    for (int f = 0; f < funcs; f++) begin
      bytes[f] = ((dir == 0) ? read_bytes[f] : write_bytes[f]) - bytes[f];
      total += bytes[f];
    end
    worst = 0.0;
    for (int f = 0; f < funcs; f++) begin
      real share, target, error;
      share = real'(bytes[f]) / real'(total);
      target = real'(1 + f % 8) / real'(weight_sum);
      error = (share > target ? share - target : target - share) / target;
      if (error > worst) worst = error;
      if (f < 8 || error > 0.05) begin
        $display("  %s function %0d weight %0d: %0d bytes, share %0.4f, target %0.4f", what, f,
                 1 + f % 8, bytes[f], share, target);
      end
      if (error > 0.05) fail($sformatf("%s share of function %0d off by more than 5%%", what, f));
    end
    $display("  %s: %0d bytes in the window, worst share error %0.2f%%", what, total,
             100.0 * worst);
    for (int f = 0; f < funcs; f++) begin
      func_teardown[f] = 1'b1;
      func_bme[f] = 1'b0;
    end
    u_xlat.min_latency = 2;
    u_xlat.max_latency = 20;
    u_tags.min_latency = 20;
    u_tags.max_latency = 40;
    drain(200000);
    for (int f = 0; f < funcs; f++) begin
      func_teardown[f] = 1'b0;
      func_bme[f] = 1'b1;
      set_weight(f, 1);
    end
  endtask

  // Both directions at once on every function with 4 KiB copies
  task automatic test_throughput();
    longint unsigned rd_start, wr_start, rd_bytes, wr_bytes;
    real rd_rate, wr_rate;
    u_tags.min_latency = 600;
    u_tags.max_latency = 650;
    for (int i = 0; i < 3; i++) begin
      for (int f = 0; f < NumFunc; f++) begin
        add_desc(f, 0, 64'h0000_0100_0000_0000 + (64'(f) << 24) + 64'(i) * 64'h1000, 48'(i) << 12,
                 4096);
        add_desc(f, 1, 64'h0000_0200_0000_0000 + (64'(f) << 24) + 64'(i) * 64'h1000, 48'(i) << 12,
                 4096);
      end
    end
    wait_cycles(2000);
    rd_start = 0;
    wr_start = 0;
    for (int f = 0; f < NumFunc; f++) begin
      rd_start += read_bytes[f];
      wr_start += write_bytes[f];
    end
    wait_cycles(8000);
    rd_bytes = 0;
    wr_bytes = 0;
    for (int f = 0; f < NumFunc; f++) begin
      rd_bytes += read_bytes[f];
      wr_bytes += write_bytes[f];
    end
    rd_rate = real'(rd_bytes - rd_start) / 8000.0;
    wr_rate = real'(wr_bytes - wr_start) / 8000.0;
    $display(
        "  reads %0.1f bytes per cycle, writes %0.1f bytes per cycle (90%% of the link is 57.6)",
        rd_rate, wr_rate);
    if (rd_rate < 57.6) fail("read issue rate below 90% of the link");
    if (wr_rate < 57.6) fail("write issue rate below 90% of the link");
    drain();
  endtask

  task automatic test_fair_write();
    u_wr.ready_every = 4;
    measure_shares(1, "write");
  endtask

  // Records often leave a weight-4 function at a deficit just below zero
  task automatic test_fair_write_records();
    u_wr.ready_every = 4;
    measure_shares(1, "write", 1, 64);
  endtask

  task automatic test_fair_read();
    u_tags.min_latency = 1500;
    u_tags.max_latency = 1500;
    measure_shares(0, "read");
  endtask

  // RQ takes a header in about one cycle of ten, so reads are backlogged behind it
  task automatic test_fair_read_walks();
    u_tags.min_latency = 500;
    u_tags.max_latency = 700;
    rq_hdr_pct = 10;
    measure_walk_shares(0, "read", NumFunc, 600, 900, 1 << 20);
  endtask

  task automatic test_fair_write_walks();
    u_wr.ready_every = 4;
    measure_walk_shares(1, "write", NumFunc, 600, 900, 1 << 20);
  endtask

  task automatic test_reset_mid();
    reg_rsp_t rsp;
    random_traffic(8, 40, 8000);
    wait_cycles(500);
    reset_dut();
    reg_access(1'b0, func_t'(3), MfWeight, '0, '0, rsp);
    if (rsp.err || rsp.rdata[7:0] != 8'd1) fail("register read after reset failed");
    test_h2d_basic();
  endtask

  // Run

  int passed;
  int failed;
  string test_filter;
  string test_names[$] = '{
      "regs",
      "h2d_basic",
      "d2h_basic",
      "leaf_modes",
      "priority",
      "rq_alternate",
      "gate_drop",
      "xlat_fault",
      "xlat_retry",
      "copy_random",
      "copy_many",
      "epoch_flip",
      "teardown",
      "teardown_xlat_held",
      "scrub",
      "quota_max",
      "quota_min",
      "quota_min_above_max",
      "quota_unreachable",
      "quota_pool_stuck_lines",
      "quota_pool_stuck_tags",
      "quota_pool_waiter_served",
      "fail_stop",
      "halt_stop",
      "fail_queue_stop",
      "read_fail_queue_stop",
      "throughput",
      "fair_write",
      "fair_write_records",
      "fair_read",
      "fair_read_walks",
      "fair_write_walks",
      "reset_mid"
  };

  task automatic run(string name);
    int errors_before;
    if (test_filter != "" && test_filter != name) return;
    $display("Running %s", name);
    reset_dut();
    errors_before = errors;
    case (name)
      "regs": test_regs();
      "h2d_basic": test_h2d_basic();
      "d2h_basic": test_d2h_basic();
      "copy_random": test_copy_random();
      "copy_many": test_copy_many();
      "leaf_modes": test_leaf_modes();
      "xlat_fault": test_xlat_fault();
      "xlat_retry": test_xlat_retry();
      "epoch_flip": test_epoch_flip();
      "teardown": test_teardown();
      "teardown_xlat_held": test_teardown_xlat_held();
      "gate_drop": test_gate_drop();
      "scrub": test_scrub();
      "priority": test_priority();
      "rq_alternate": test_rq_alternate();
      "quota_max": test_quota_max();
      "quota_min": test_quota_min();
      "quota_min_above_max": test_quota_min_above_max();
      "quota_unreachable": test_quota_unreachable();
      "quota_pool_stuck_lines": test_quota_pool_stuck_lines();
      "quota_pool_stuck_tags": test_quota_pool_stuck_tags();
      "quota_pool_waiter_served": test_quota_pool_waiter_served();
      "fail_stop": test_fail_stop();
      "halt_stop": test_halt_stop();
      "fail_queue_stop": test_fail_queue_stop();
      "read_fail_queue_stop": test_read_fail_queue_stop();
      "throughput": test_throughput();
      "fair_write": test_fair_write();
      "fair_write_records": test_fair_write_records();
      "fair_read": test_fair_read();
      "fair_read_walks": test_fair_read_walks();
      "fair_write_walks": test_fair_write_walks();
      "reset_mid": test_reset_mid();
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %0d errors", name, errors - errors_before);
      failed++;
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    passed = 0;
    failed = 0;
    next_slot = 0;
    if (!$value$plusargs("TEST=%s", test_filter)) test_filter = "";
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (test_names[i]) run(test_names[i]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
