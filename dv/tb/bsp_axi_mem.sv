// AXI4 device memory

module bsp_axi_mem
  import bsp_pkg::*;
  import bsp_mem_pkg::*;
  import bsp_tb_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,

  input  logic              awvalid_i,
  output logic              awready_o,
  input  logic [AxiIdW-1:0] awid_i,
  input  dev_addr_t         awaddr_i,
  input  logic [7:0]        awlen_i,
  input  logic [2:0]        awsize_i,
  input  logic [1:0]        awburst_i,
  input  logic              wvalid_i,
  output logic              wready_o,
  input  data_t             wdata_i,
  input  strb_t             wstrb_i,
  input  logic              wlast_i,
  output logic              bvalid_o,
  input  logic              bready_i,
  output logic [AxiIdW-1:0] bid_o,
  output logic [1:0]        bresp_o,
  input  logic              arvalid_i,
  output logic              arready_o,
  input  logic [AxiIdW-1:0] arid_i,
  input  dev_addr_t         araddr_i,
  input  logic [7:0]        arlen_i,
  input  logic [2:0]        arsize_i,
  input  logic [1:0]        arburst_i,
  output logic              rvalid_o,
  input  logic              rready_i,
  output logic [AxiIdW-1:0] rid_o,
  output data_t             rdata_o,
  output logic [1:0]        rresp_o,
  output logic              rlast_o
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Backpressure and latency knobs
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned b_gap_pct = 0;
  int unsigned ar_stall_pct = 0;
  int unsigned r_gap_pct = 0;
  int unsigned b_latency = 4;
  int unsigned r_latency_min = 0;
  int unsigned r_latency_max = 0;
  bit check_targets = 1;

  // Accept no read address while an accepted burst still has beats to return
  bit ar_hold_while_reading = 0;

  bsp_rng rng = new(9);

  function automatic void set_seed(int unsigned value);
    rng = new(value * 17 + 5);
  endfunction

  typedef struct {
    int id;
    addr_t addr;
    int len;
    longint unsigned ready_cycle;
  } burst_t;

  typedef struct {
    data_t data;
    strb_t strb;
    logic last;
  } wbeat_t;

  typedef struct {
    int id;
    logic [1:0] resp;
    longint unsigned ready_cycle;
  } bresp_t;

  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  bresp_t b_queue[$];
  burst_t ar_queue[$];
  int r_beat;
  int unsigned write_bursts;
  int unsigned read_bursts;

  function automatic int window_of(addr_t addr);
    foreach (dev_windows[i])
      if (addr >= dev_windows[i].base && addr < dev_windows[i].base + dev_windows[i].size)
        return i;
    return -1;
  endfunction

  function automatic bit in_error(addr_t base, addr_t size);
    foreach (axi_errors[i])
      if (base < axi_errors[i].base + axi_errors[i].size && axi_errors[i].base < base + size)
        return 1;
    return 0;
  endfunction

  // Device bytes that one H2D copy of the test may write
  function automatic bit expected_range(addr_t low, addr_t high);
    foreach (copies[i]) begin
      addr_t base;
      if (copies[i].dir != int'(DIR_H2D)) continue;
      base = dev_base(copies[i].func) + copies[i].dev_off;
      if (low >= base && high < base + addr_t'(copies[i].length)) return 1;
    end
    return 0;
  endfunction

  // Check that the strobed bytes of a beat lie in an aperture and in a copy's destination
  function automatic void check_beat(addr_t beat_addr, strb_t strb);
    int low = 0;
    int high = 63;
    int window;
    while (!strb[low]) low++;
    while (!strb[high]) high--;
    window = window_of(beat_addr + addr_t'(low));
    if (window < 0 || window_of(beat_addr + addr_t'(high)) != window) begin
      tb_error($sformatf("isolation: AXI write to %h, bytes %0d to %0d, outside every aperture",
                         beat_addr, low, high));
      return;
    end
    dev_windows[window].write_bytes += longint'($countones(strb));
    if (check_targets && !expected_range(beat_addr + addr_t'(low), beat_addr + addr_t'(high)))
      tb_error($sformatf("AXI write to %h, bytes %0d to %0d, which no copy targets", beat_addr,
                         low, high));
  endfunction

  // Burst rules shared by both channels
  function automatic void check_burst(string channel, addr_t addr, int len, logic [2:0] size,
                                      logic [1:0] burst);
    addr_t first = addr & ~addr_t'(63);
    addr_t last = first + addr_t'(64) * (addr_t'(len) + 1) - 1;
    if (burst != 2'b01) tb_error($sformatf("AXI %s burst type %b at %h", channel, burst, addr));
    if (size != 3'd6) tb_error($sformatf("AXI %s size %0d at %h", channel, size, addr));
    if (addr[5:0] != 0) tb_error($sformatf("AXI %s address %h is not a multiple of 64", channel, addr));
    if (len > 8) tb_error($sformatf("AXI %s at %h has %0d beats", channel, addr, len + 1));
    if ((addr >> 12) != (last >> 12))
      tb_error($sformatf("AXI %s at %h length %0d crosses 4 KiB", channel, addr, len + 1));
  endfunction

  // Apply one whole write burst
  function automatic void complete_write();
    burst_t aw = aw_queue.pop_front();
    addr_t first = aw.addr & ~addr_t'(63);
    bit failed = in_error(first, addr_t'(64) * (addr_t'(aw.len) + 1));
    bresp_t rsp;
    for (int b = 0; b <= aw.len; b++) begin
      wbeat_t beat = w_queue.pop_front();
      addr_t beat_addr = first + addr_t'(64 * b);
      if (beat.last != (b == aw.len))
        tb_error($sformatf("AXI W beat %0d of %0d at %h has wlast %0b", b, aw.len + 1, aw.addr,
                           beat.last));
      if (beat.strb != '0) check_beat(beat_addr, beat.strb);
      if (!failed)
        for (int k = 0; k < 64; k++)
          if (beat.strb[k]) axi_mem.write8(beat_addr + addr_t'(k), beat.data[8 * k +: 8]);
    end
    rsp.id = aw.id;
    rsp.resp = failed ? RespSlverr : RespOkay;
    rsp.ready_cycle = cycle + longint'(rng.below(b_latency + 1));
    b_queue.push_back(rsp);
    write_bursts++;
  endfunction

  // Read data of one beat
  function automatic data_t read_beat(addr_t beat_addr);
    data_t data = '0;
    for (int k = 0; k < 64; k++) data[8 * k +: 8] = axi_mem.read8(beat_addr + addr_t'(k));
    return data;
  endfunction

  initial begin
    awready_o = 1'b0;
    wready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
    arready_o = 1'b0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
    r_beat = 0;
  end

  // Model state changes at the edge and is read again within the same edge
  /* verilator lint_off BLKSEQ */
  // Write channels
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
    end else begin
      if (awvalid_i && awready_o) begin
        burst_t aw;
        aw.id = int'(awid_i);
        aw.addr = addr_t'(awaddr_i);
        aw.len = int'(awlen_i);
        check_burst("AW", aw.addr, aw.len, awsize_i, awburst_i);
        aw_queue.push_back(aw);
      end
      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        w_queue.push_back(beat);
      end
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].len + 1) complete_write();
      if (bvalid_o && bready_i) begin
        void'(b_queue.pop_front());
        bvalid_o <= 1'b0;
      end
      if (!(bvalid_o && !bready_i) && b_queue.size() > 0 && b_queue[0].ready_cycle <= cycle &&
          !rng.chance(b_gap_pct)) begin
        bvalid_o <= 1'b1;
        bid_o <= AxiIdW'(b_queue[0].id);
        bresp_o <= b_queue[0].resp;
      end
      awready_o <= !rng.chance(aw_stall_pct);
      wready_o <= !rng.chance(w_stall_pct);
    end
  end

  // Read channels
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_queue.delete();
      r_beat = 0;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
    end else begin
      if (arvalid_i && arready_o) begin
        burst_t ar;
        int window;
        addr_t first;
        ar.id = int'(arid_i);
        ar.addr = addr_t'(araddr_i);
        ar.len = int'(arlen_i);
        ar.ready_cycle = cycle + longint'(r_latency_min);
        if (r_latency_max > r_latency_min)
          ar.ready_cycle += longint'(rng.below(r_latency_max - r_latency_min + 1));
        first = ar.addr & ~addr_t'(63);
        check_burst("AR", ar.addr, ar.len, arsize_i, arburst_i);
        window = window_of(ar.addr);
        if (window < 0 || window_of(first + addr_t'(64) * (addr_t'(ar.len) + 1) - 1) != window)
          tb_error($sformatf("isolation: AXI read %h length %0d outside every aperture", ar.addr,
                             ar.len + 1));
        else dev_windows[window].read_bytes += 64 * (longint'(ar.len) + 1);
        ar_queue.push_back(ar);
        read_bursts++;
      end
      if (rvalid_o && rready_i) begin
        rvalid_o <= 1'b0;
        if (r_beat == ar_queue[0].len) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!(rvalid_o && !rready_i) && ar_queue.size() > 0 && ar_queue[0].ready_cycle <= cycle &&
          !rng.chance(r_gap_pct)) begin
        automatic addr_t beat_addr = (ar_queue[0].addr & ~addr_t'(63)) + addr_t'(64 * r_beat);
        rvalid_o <= 1'b1;
        rid_o <= AxiIdW'(ar_queue[0].id);
        rdata_o <= read_beat(beat_addr);
        rresp_o <= in_error(beat_addr, 64) ? RespSlverr : RespOkay;
        rlast_o <= (r_beat == ar_queue[0].len);
      end
      arready_o <= !rng.chance(ar_stall_pct) && !(ar_hold_while_reading && ar_queue.size() != 0);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
