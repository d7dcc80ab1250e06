// D2H staging stand-in for the scheduler testbench

module sched_wr_bfm
  import bsp_pkg::*;
  import sched_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  wr_req_t  req_i,
    output logic     hdr_valid_o,
    input  logic     hdr_ready_i,
    output rq_hdr_t  hdr_o,
    input  logic     drop_i,
    output logic     data_valid_o,
    input  logic     data_ready_i,
    output rq_beat_t data_o
);

  typedef struct {
    wr_req_t req;
    int serial;
    longint unsigned due;
  } staged_t;

  // Settings the tests change
  int ready_pct = 100;
  int ready_every = 1;
  int depth = 8;
  int latency = 6;
  int data_pct = 100;

  // Observations
  int taken;
  int dropped;
  int serial_next;
  staged_t staged[$];
  rq_beat_t beats[$];
  longint unsigned cycle;

  function automatic int beat_count(wr_req_t req);
    return lines_of(req.host_addr, int'(req.len));
  endfunction

  function automatic rq_beat_t make_beat(int serial, int index, int count);
    rq_beat_t beat;
    beat.data  = {16'h5752, 16'(serial), 16'(index), 464'(0)};
    beat.dw_en = '1;
    beat.last  = (index == count - 1);
    return beat;
  endfunction

  // Take requests while there is room, present each as a header and its beats
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= #0.2 1'b0;
      hdr_valid_o <= #0.2 1'b0;
      hdr_o <= #0.2 '0;
      data_valid_o <= #0.2 1'b0;
      data_o <= #0.2 '0;
      staged.delete();
      beats.delete();
      taken = 0;
      dropped = 0;
      serial_next = 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      if (req_valid_i && req_ready_o) begin
        staged_t entry;
        entry.req = req_i;
        entry.serial = serial_next;
        entry.due = cycle + longint'(latency);
        serial_next++;
        staged.push_back(entry);
        taken++;
      end
      req_ready_o <= #0.2 (staged.size() < depth) && ($urandom_range(
          99
      ) < ready_pct) && ((cycle % longint'(ready_every)) == 0);

      // Retire the presented header
      if (hdr_valid_o && hdr_ready_i) begin
        staged_t head;
        head = staged.pop_front();
        if (drop_i) begin
          dropped++;
        end else begin
          for (int b = 0; b < beat_count(head.req); b++) begin
            beats.push_back(make_beat(head.serial, b, beat_count(head.req)));
          end
        end
      end

      // Present the next header, holding one that waits
      if (hdr_valid_o && !hdr_ready_i) begin
        hdr_valid_o <= #0.2 1'b1;
      end else if (staged.size() != 0 && staged[0].due <= cycle) begin
        wr_req_t req;
        req = staged[0].req;
        hdr_valid_o <= #0.2 1'b1;
        hdr_o <= #0.2 '{
            hdr: mem_hdr(req.host_addr, 13'(req.len), 1'b1, 8'h00),
            func: req.func,
            qnum: req.qnum,
            translated: 1'b1,
            xfunc: req.xfunc,
            perm_ok: req.write_ok,
            epoch: req.epoch,
            beats: BeatCountW'(beat_count(req))
        };
      end else begin
        hdr_valid_o <= #0.2 1'b0;
      end

      // Move payload beats
      if (data_valid_o && data_ready_i) void'(beats.pop_front());
      if (data_valid_o && !data_ready_i) begin
        data_valid_o <= #0.2 1'b1;
      end else if (beats.size() != 0 && $urandom_range(99) < data_pct) begin
        data_valid_o <= #0.2 1'b1;
        data_o <= #0.2 beats[0];
      end else begin
        data_valid_o <= #0.2 1'b0;
      end
    end
  end

endmodule
