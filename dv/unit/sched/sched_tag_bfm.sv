// Tag pool and quota returns for the scheduler testbench

module sched_tag_bfm
  import bsp_pkg::*;
  import sched_tb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic                 fetch_tag_valid_o,
    output tag_t                 fetch_tag_o,
    output logic                 data_tag_valid_o,
    output tag_t                 data_tag_o,
    input  logic                 rd_issue_valid_i,
    input  rd_issue_t            rd_issue_i,
    output logic           [1:0] release_valid_o,
    output quota_release_t [1:0] release_o
);

  typedef struct {
    tag_t tag;
    tag_class_e tclass;
    int func;
    int lines;
    longint unsigned due;
  } busy_t;

  // Settings the tests change
  int min_latency = 20;
  int max_latency = 60;
  bit hold = 1'b0;
  bit func_hold[NumFunc];

  // Observations
  int tags_held[NumFunc];
  int lines_held[NumFunc];
  int tags_peak[NumFunc];
  int lines_peak[NumFunc];
  int tags_total;
  int lines_total;
  int errors;

  tag_t data_free[$];
  tag_t fetch_free[$];
  busy_t busy[$];
  longint unsigned cycle;

  task automatic clear_peaks();
    for (int f = 0; f < NumFunc; f++) begin
      tags_peak[f]  = tags_held[f];
      lines_peak[f] = lines_held[f];
    end
  endtask

  function automatic int outstanding();
    return busy.size();
  endfunction

  // Hand out tags, take them back after a delay and return quota
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_free.delete();
      fetch_free.delete();
      busy.delete();
      for (int t = FirstDataTag; t < NumTag; t++) data_free.push_back(tag_t'(t));
      for (int t = NumWalkTag; t < FirstDataTag; t++) fetch_free.push_back(tag_t'(t));
      for (int f = 0; f < NumFunc; f++) begin
        tags_held[f]  = 0;
        lines_held[f] = 0;
        tags_peak[f]  = 0;
        lines_peak[f] = 0;
      end
      tags_total = 0;
      lines_total = 0;
      errors = 0;
      cycle <= 0;
      release_valid_o <= #0.2 '0;
      release_o <= #0.2 '0;
      data_tag_valid_o <= #0.2 1'b0;
      data_tag_o <= #0.2 '0;
      fetch_tag_valid_o <= #0.2 1'b0;
      fetch_tag_o <= #0.2 '0;
    end else begin
      logic [1:0] valid;
      quota_release_t [1:0] entry;
      int port;
      cycle <= cycle + 1;

      // Take the issued tag
      if (rd_issue_valid_i) begin
        busy_t issued;
        issued.tag = rd_issue_i.tag;
        issued.tclass = rd_issue_i.tclass;
        issued.func = int'(rd_issue_i.func);
        issued.lines = lines_of(host_addr_t'(rd_issue_i.host_lo), int'(rd_issue_i.len));
        issued.due = cycle + longint'(min_latency + $urandom_range(max_latency - min_latency));
        if (rd_issue_i.tclass == TC_DATA) begin
          if (data_free.size() == 0 || data_free[0] != rd_issue_i.tag) begin
            $display("ERROR tag_bfm: data tag %0d is not the head of the free list",
                     rd_issue_i.tag);
            errors++;
          end else begin
            void'(data_free.pop_front());
          end
          tags_held[issued.func]++;
          lines_held[issued.func] += issued.lines;
          tags_total++;
          lines_total += issued.lines;
          if (tags_held[issued.func] > tags_peak[issued.func])
            tags_peak[issued.func] = tags_held[issued.func];
          if (lines_held[issued.func] > lines_peak[issued.func])
            lines_peak[issued.func] = lines_held[issued.func];
          busy.push_back(issued);
        end else if (rd_issue_i.tclass == TC_FETCH) begin
          if (fetch_free.size() == 0 || fetch_free[0] != rd_issue_i.tag) begin
            $display("ERROR tag_bfm: fetch tag %0d is not the head of the free list",
                     rd_issue_i.tag);
            errors++;
          end else begin
            void'(fetch_free.pop_front());
          end
          busy.push_back(issued);
        end
      end

      // Finish up to two reads a cycle
      valid = '0;
      entry = '0;
      port  = 0;
      if (!hold) begin
        for (int i = 0; i < busy.size() && port < 2; i++) begin
          if (busy[i].due <= cycle
              && !(busy[i].tclass == TC_DATA && func_hold[busy[i].func])) begin
            if (busy[i].tclass == TC_DATA) begin
              valid[port] = 1'b1;
              entry[port] = '{func: func_t'(busy[i].func), tag: 1'b1, lines: 4'(busy[i].lines)};
              tags_held[busy[i].func]--;
              lines_held[busy[i].func] -= busy[i].lines;
              tags_total--;
              lines_total -= busy[i].lines;
              data_free.push_back(busy[i].tag);
              port++;
            end else begin
              fetch_free.push_back(busy[i].tag);
            end
            busy.delete(i);
            i--;
          end
        end
      end

      // Drive each output once, as two delayed writes of one signal may land in either order
      release_valid_o <= #0.2 valid;
      release_o <= #0.2 entry;
      data_tag_valid_o <= #0.2 (data_free.size() != 0);
      data_tag_o <= #0.2 (data_free.size() != 0) ? data_free[0] : '0;
      fetch_tag_valid_o <= #0.2 (fetch_free.size() != 0);
      fetch_tag_o <= #0.2 (fetch_free.size() != 0) ? fetch_free[0] : '0;
    end
  end

endmodule
