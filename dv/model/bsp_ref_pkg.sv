// Endpoint reference model

package bsp_ref_pkg;

  import bsp_pkg::*;
  import bsp_mem_pkg::*;

  // Host completion error kinds
  localparam int HostUr = 1;
  localparam int HostCa = 2;
  localparam int HostPoison = 3;
  localparam int HostDrop = 4;
  localparam int HostCrs = 5;
  localparam int HostReserved = 6;
  localparam int HostReservedDrop = 7;

  localparam int NoQueue = -1;
  localparam int PrintLimit = 10;

  // Register map at full width
  localparam int FuncBar = int'(BarFunc);
  localparam int MgmtBar = int'(BarMgmt);
  localparam addr_t QueueRegEnd = addr_t'(FnQueueBase) + addr_t'(QueuesPerFunc * FnQueueStride);
  localparam addr_t DoorbellBase = addr_t'(FnDoorbellBase);
  localparam addr_t DoorbellEnd = DoorbellBase + addr_t'(QueuesPerFunc * FnDoorbellStride);
  localparam addr_t MsixBase = addr_t'(FnMsixTable);
  localparam addr_t MsixEnd = MsixBase + addr_t'(MsixVectors * 16);
  localparam addr_t MgmtFuncBase = addr_t'(MgFuncBase);
  localparam addr_t MgmtFuncEnd = MgmtFuncBase + addr_t'(NumFunc * MgFuncStride);

  typedef struct {
    addr_t addr;
    longint unsigned len;
    int kind;
  } error_range_t;

  // Fault as read back by the testbench
  typedef struct {
    int func;
    int qnum;
    int kind;
    longint unsigned addr;
  } ref_fault_t;

  // Translation of one address
  typedef struct {
    xlat_fault_e fault;
    addr_t pa;
    longint unsigned room;
  } xlat_result_t;

  // Host piece of a copy
  typedef struct {
    longint unsigned pos;
    addr_t pa;
    longint unsigned len;
  } segment_t;

  // Error met by a copy, at a byte position of the descriptor
  typedef struct {
    longint unsigned pos;
    status_e status;
    fault_kind_e kind;
    longint addr;
  } copy_event_t;

  class ref_record;
    int func;
    int qnum;
    int index;
    int desc;
    int unsigned cookie;
    bit [15:0] status_set;
    bit phase;
    addr_t addr;
    bit required;
    bit arrived;
    bit irq;
    int vector;
    bit entry_kept;
    addr_t entry_addr;
    longint unsigned entry_control;
    addr_t old_addr;
    bit old_allowed;
  endclass

  class ref_msi;
    int func;
    int vector;
    addr_t addr;
    int unsigned data;
    ref_record record;
    bit required;
    bit arrived;
  endclass

  class ref_fault_exp;
    int func;
    int qnum;
    fault_kind_e kind;
    longint addr;
    bit required;
    bit repeatable;
  endclass

  class ref_desc;
    int id;
    int func;
    int qnum;
    bit d2h;
    bit fence;
    bit retired;
    bit unknown_result;
    bit refused;
    bit dest_is_host;
    addr_t dest_addr[$];
    longint unsigned dest_len[$];
    addr_t source_addr[$];
    longint unsigned source_len[$];
  endclass

  class ref_queue;
    bit enabled;
    int log2_size = MinRingLog2;
    int vector;
    addr_t desc_base;
    addr_t cpl_base;
    int head;
    int fetch;
    int tail;
    bit wrap;
    bit halted;
    status_e error = ST_OK;
    bit [15:0] error_also;
    int restart_desc = -1;
    status_e restart_error = ST_OK;
    int retired_head;
    bit retired_wrap;
    ref_record records[$];
  endclass

  class bsp_ref_model;
    bsp_mem host;
    bsp_mem dev;

    bit verbose;

    // Sideband and function state
    protected bit vf_enabled;
    protected int num_vfs;
    protected bit func_bme[NumFunc];
    protected bit func_mse[NumFunc];
    protected bit func_msix_en[NumFunc];
    protected bit func_msix_mask[NumFunc];
    protected int func_mps[NumFunc];
    protected int func_mrrs[NumFunc];
    protected bit func_lenient[NumFunc];
    protected bit [14:0] fault_status_required[NumFunc];
    protected bit [14:0] fault_status_allowed[NumFunc];

    // Registers as 64-bit words, keyed by function, BAR and offset
    protected longint unsigned regs[longint unsigned];

    protected ref_queue queues[NumFunc][QueuesPerFunc];
    protected bit [MsixVectors-1:0] pending[NumFunc];
    protected ref_record pending_record[NumFunc][MsixVectors];

    // Expected events
    protected ref_msi msi_exp[NumFunc][MsixVectors][$];
    protected ref_fault_exp fault_exp[$];
    protected int halts[$];

    // Injected errors
    protected error_range_t host_errors[$];
    protected error_range_t axi_errors[$];

    // Undetermined bytes and ordering bookkeeping
    protected bit host_unknown[addr_t];
    protected bit dev_unknown[addr_t];
    protected ref_desc live[$];
    protected ref_desc descs[$];

    protected int refusals;
    protected int fault_events;

    // Mixed traffic: MSI-X events taken at record arrival, with mask races left open
    bit mixed_mode;
    longint unsigned now;
    longint unsigned race_window = 2000;
    protected longint unsigned mask_stamp[NumFunc];
    protected bit [MsixVectors-1:0] pending_unsure[NumFunc];
    protected bit bme_halted[NumFunc][QueuesPerFunc];

    function new();
      host = new("ref_host");
      dev = new("ref_dev");
      verbose = $test$plusargs("ref_verbose") != 0;
      foreach (queues[f, q]) queues[f][q] = new();
    endfunction

    // Register store

    protected function longint unsigned reg_key(int func, int bar, addr_t word);
      return (longint'(func) << 24) | (longint'(bar) << 20) | (word & 64'hffff8);
    endfunction

    protected function longint unsigned reg_reset(int bar, addr_t word);
      // Vector control of every MSI-X entry resets masked
      if (bar == FuncBar && word >= MsixBase && word < MsixEnd && word[3])
        return 64'h1_0000_0000;
      return 0;
    endfunction

    protected function longint unsigned reg_read(int func, int bar, addr_t word);
      longint unsigned key = reg_key(func, bar, word);
      return regs.exists(key) ? regs[key] : reg_reset(bar, word);
    endfunction

    protected function void reg_store(int func, int bar, addr_t word, longint unsigned value);
      regs[reg_key(func, bar, word)] = value;
    endfunction

    protected function longint unsigned mgmt_func(int func, logic [5:0] field);
      return reg_read(0, MgmtBar, MgmtFuncBase + addr_t'(func * MgFuncStride) + addr_t'(field));
    endfunction

    protected function addr_t aperture_base(int func);
      return mgmt_func(func, MfAperBase) & ((64'd1 << DevAddrW) - 1);
    endfunction

    protected function longint unsigned aperture_size(int func);
      return mgmt_func(func, MfAperSize) & ((64'd1 << DevAddrW) - 1);
    endfunction

    protected function bit xlat_bypass(int func);
      longint unsigned control = mgmt_func(func, MfXlatCtrl);
      return control[0];
    endfunction

    protected function addr_t xlat_root(int func);
      return mgmt_func(func, MfXlatRoot) & 64'h000f_ffff_ffff_f000;
    endfunction

    // Function state

    function bit func_enabled(int func);
      return func == 0 || (vf_enabled && func <= num_vfs);
    endfunction

    // Bookkeeping helpers

    protected function void refuse(string text);
      if (refusals < PrintLimit) $display("[ref] ERROR model refuses the case: %s", text);
      refusals++;
    endfunction

    // An address of -1 matches any address
    protected function void add_fault(int func, int qnum, fault_kind_e kind, bit required,
                                      bit repeatable = 0, longint addr = -1);
      ref_fault_exp entry = new();
      entry.func = func;
      entry.qnum = qnum;
      entry.kind = kind;
      entry.addr = (addr < 0) ? addr : addr & 64'h0000_ffff_ffff_ffff;
      entry.required = required;
      entry.repeatable = repeatable;
      fault_exp.push_back(entry);
      if (required) fault_status_required[func][kind] = 1;
      fault_status_allowed[func][kind] = 1;
      fault_events++;
      if (verbose) $display("[ref] fault f%0d q%0d %s%s", func, qnum, kind.name(),
                            required ? "" : " (optional)");
    endfunction

    protected function void set_host(addr_t addr, byte unsigned value);
      host.write8(addr, value);
      if (host_unknown.exists(addr)) host_unknown.delete(addr);
    endfunction

    protected function void set_dev(addr_t addr, byte unsigned value);
      dev.write8(addr, value);
      if (dev_unknown.exists(addr)) dev_unknown.delete(addr);
    endfunction

    protected function void mark_unknown(bit is_host, addr_t addr, longint unsigned len);
      for (longint unsigned i = 0; i < len; i++) begin
        if (is_host) host_unknown[addr + i] = 1;
        else dev_unknown[addr + i] = 1;
      end
    endfunction

    protected function bit any_unknown(bit is_host, addr_t addr, longint unsigned len);
      for (longint unsigned i = 0; i < len; i++) begin
        if (is_host && host_unknown.exists(addr + i)) return 1;
        if (!is_host && dev_unknown.exists(addr + i)) return 1;
      end
      return 0;
    endfunction

    protected function bit overlaps(addr_t a, longint unsigned a_len, addr_t b,
                                    longint unsigned b_len);
      return a_len != 0 && b_len != 0 && a < b + b_len && b < a + a_len;
    endfunction

    // First failing host read kind for a read of [addr, addr+len), or 0. A reserved status
    // followed by the data fails nothing.
    protected function int host_read_error(addr_t addr, longint unsigned len);
      foreach (host_errors[i])
        if (host_errors[i].kind != HostReserved &&
            overlaps(addr, len, host_errors[i].addr, host_errors[i].len))
          return host_errors[i].kind;
      return 0;
    endfunction

    // Expect one FK_CPL_UNEXPECTED of the reading function, addressed by tag, for every read of
    // [addr, addr+len) that a reserved status hits, with reads cut at multiples of limit
    protected function void reserved_status_faults(int func, addr_t addr, longint unsigned len,
                                                   longint unsigned limit, bit required);
      foreach (host_errors[i]) begin
        addr_t low;
        addr_t high;
        if (!(host_errors[i].kind inside {HostReserved, HostReservedDrop})) continue;
        if (!overlaps(addr, len, host_errors[i].addr, host_errors[i].len)) continue;
        low = (addr > host_errors[i].addr) ? addr : host_errors[i].addr;
        high = (addr + len < host_errors[i].addr + host_errors[i].len) ? addr + len :
               host_errors[i].addr + host_errors[i].len;
        for (addr_t block = low / limit; block <= (high - 1) / limit; block++)
          add_fault(func, 0, FK_CPL_UNEXPECTED, required, 1);
      end
    endfunction

    protected function status_e host_status(int kind);
      case (kind)
        HostUr, HostCrs: return ST_CPL_UR;
        HostCa: return ST_CPL_CA;
        HostPoison: return ST_POISON;
        default: return ST_TIMEOUT;
      endcase
    endfunction

    protected function fault_kind_e host_fault(int kind);
      case (kind)
        HostUr, HostCrs: return FK_CPL_UR;
        HostCa: return FK_CPL_CA;
        HostPoison: return FK_CPL_POISON;
        default: return FK_CPL_TIMEOUT;
      endcase
    endfunction

    // Translation

    function xlat_result_t translate(int func, addr_t iova, bit write);
      xlat_result_t result;
      addr_t table_base;
      result.fault = XF_NONE;
      result.pa = iova;
      result.room = ~iova + 1;
      if (result.room == 0) result.room = 64'hffff_ffff_ffff_ffff;

      // Pass through in bypass mode
      if (xlat_bypass(func)) return result;

      // A zero root stands for the off mode of reset
      if ((iova >> IovaW) != 0 || xlat_root(func) == 0) begin
        result.fault = XF_RANGE;
        return result;
      end

      // Walk the three levels
      table_base = xlat_root(func);
      for (int level = 0; level < 3; level++) begin
        int shift = 30 - 9 * level;
        addr_t entry_addr = table_base + ((iova >> shift) & 511) * 8;
        longint unsigned entry;
        longint unsigned leaf_size;
        addr_t page;

        int read_error = host_read_error(entry_addr & ~64'h3f, 64);
        reserved_status_faults(0, entry_addr & ~64'h3f, 64, 64, 0);
        if (read_error != 0) begin
          add_fault(0, 0, host_fault(read_error), 0, 1, longint'(entry_addr & ~64'h3f));
          result.fault = XF_WALK_ERROR;
          return result;
        end
        if (any_unknown(1, entry_addr, 8))
          refuse($sformatf("table entry at %h is undetermined", entry_addr));
        entry = host.read64(entry_addr);

        if (!entry[0]) begin
          result.fault = XF_INVALID;
          return result;
        end
        if (entry[63:52] != 0 || entry[11:4] != 0) begin
          result.fault = XF_RESERVED;
          return result;
        end
        page = entry & 64'h000f_ffff_ffff_f000;
        if (!entry[3] && level < 2) begin
          table_base = page;
          continue;
        end

        // Leaf found
        leaf_size = 64'd1 << shift;
        if ((page & (leaf_size - 1)) != 0) begin
          result.fault = XF_MISALIGNED;
          return result;
        end
        if (write ? !entry[2] : !entry[1]) begin
          result.fault = XF_PERMISSION;
          return result;
        end
        result.pa = page | (iova & (leaf_size - 1));
        result.room = leaf_size - (iova & (leaf_size - 1));
        return result;
      end
      return result;
    endfunction

    // MSI-X

    protected function bit vector_masked(int func, int vector);
      longint unsigned control = reg_read(func, FuncBar, MsixBase + addr_t'(vector * 16 + 8));
      return control[32];
    endfunction

    protected function void send_msi(int func, int vector, ref_record record);
      addr_t entry = MsixBase + addr_t'(vector * 16);
      addr_t addr = reg_read(func, FuncBar, entry) & ~64'h3;
      longint unsigned control = reg_read(func, FuncBar, entry + 8);
      int unsigned data = control[31:0];
      xlat_result_t tr = translate(func, addr, 1);
      ref_msi msi;

      if (tr.fault != XF_NONE) begin
        add_fault(func, 0, FK_MSIX_XLAT, 1, 0, longint'(addr));
        return;
      end
      if (!func_bme[func]) begin
        add_fault(func, 0, FK_GATE_DROP, 1, 0, longint'(tr.pa));
        return;
      end

      // Keep the message bytes out of the memory compare
      mark_unknown(1, tr.pa, 4);
      msi = new();
      msi.func = func;
      msi.vector = vector;
      msi.addr = tr.pa;
      msi.data = data;
      msi.record = record;
      msi.required = 1;
      msi_exp[func][vector].push_back(msi);
      if (verbose) $display("[ref] msi f%0d v%0d addr %h data %h", func, vector, tr.pa, data);
    endfunction

    // Every vector acts as masked while bus mastering is off
    protected function void msix_event(int func, int vector, ref_record record);
      if (!func_msix_en[func]) return;
      if (func_msix_mask[func] || !func_bme[func] || vector_masked(func, vector)) begin
        if (!pending[func][vector]) pending_record[func][vector] = record;
        pending[func][vector] = 1;
        return;
      end
      send_msi(func, vector, record);
    endfunction

    protected function void deliver_pending(int func);
      if (!func_msix_en[func] || func_msix_mask[func] || !func_bme[func]) return;
      for (int v = 0; v < MsixVectors; v++) begin
        if (pending[func][v] && !vector_masked(func, v)) begin
          pending[func][v] = 0;
          send_msi(func, v, pending_record[func][v]);
          pending_record[func][v] = null;
        end
      end
    endfunction

    function bit [MsixVectors-1:0] pba(int func);
      return pending[func];
    endfunction

    // Ordering between descriptors

    protected function bit ordered(ref_desc first, ref_desc later);
      if (first.retired || first.id == later.id) return 1;
      return first.func == later.func && first.qnum == later.qnum && later.fence;
    endfunction

    // First overlap of two range lists, as an address and a length (0 when none)
    protected function longint unsigned overlap_of(addr_t a_addr[$], longint unsigned a_len[$],
                                                   addr_t b_addr[$], longint unsigned b_len[$],
                                                   output addr_t at);
      foreach (a_addr[i]) begin
        foreach (b_addr[j]) begin
          if (overlaps(a_addr[i], a_len[i], b_addr[j], b_len[j])) begin
            addr_t first = (a_addr[i] > b_addr[j]) ? a_addr[i] : b_addr[j];
            addr_t a_end = a_addr[i] + a_len[i];
            addr_t b_end = b_addr[j] + b_len[j];
            at = first;
            return ((a_end < b_end) ? a_end : b_end) - first;
          end
        end
      end
      at = 0;
      return 0;
    endfunction

    // Checks a new copy against every copy in flight, and returns 1 when its result is undetermined
    protected function bit check_order(ref_desc desc);
      bit unknown = 0;
      foreach (live[i]) begin
        ref_desc other = live[i];
        addr_t at;
        if (ordered(other, desc)) continue;

        // Read after write
        if (other.dest_is_host == !desc.dest_is_host && overlap_of(other.dest_addr,
            other.dest_len, desc.source_addr, desc.source_len, at) != 0) begin
          if (other.unknown_result) unknown = 1;
          else refuse_pair(desc, "reads", other, !desc.dest_is_host, at);
        end

        // Write after write
        if (other.dest_is_host == desc.dest_is_host && overlap_of(other.dest_addr,
            other.dest_len, desc.dest_addr, desc.dest_len, at) != 0) begin
          if (other.unknown_result) unknown = 1;
          else refuse_pair(desc, "writes over", other, desc.dest_is_host, at);
        end

        // Write after read
        if (other.dest_is_host == desc.dest_is_host && !other.unknown_result &&
            overlap_of(other.source_addr, other.source_len, desc.dest_addr, desc.dest_len, at) != 0)
          refuse_pair(desc, "writes what is read by", other, desc.dest_is_host, at);
      end
      return unknown;
    endfunction

    protected function void refuse_pair(ref_desc desc, string what, ref_desc other, bit is_host,
                                        addr_t at);
      if (desc.refused) return;
      desc.refused = 1;
      refuse($sformatf("descriptor %0d %s unordered descriptor %0d at %s %h", desc.id, what,
                       other.id, is_host ? "host" : "device", at));
    endfunction

    protected function void add_dest(ref_desc desc, addr_t addr, longint unsigned len);
      desc.dest_addr.push_back(addr);
      desc.dest_len.push_back(len);
    endfunction

    protected function void desc_unknown(ref_desc desc);
      desc.unknown_result = 1;
      foreach (desc.dest_addr[i])
        mark_unknown(desc.dest_is_host, desc.dest_addr[i], desc.dest_len[i]);
    endfunction

    // Ends a descriptor whose outcome is undetermined; later work is ordered after it
    protected function void retire_unknown(ref_desc desc);
      desc_unknown(desc);
      desc.retired = 1;
      release_desc(desc);
    endfunction

    protected function void release_desc(ref_desc desc);
      foreach (live[i]) begin
        if (live[i] == desc) begin
          live.delete(i);
          return;
        end
      end
    endfunction

    // Copies

    // Requests stop at multiples of the smaller of MPS or MRRS and 512 bytes
    protected function longint unsigned request_limit(int func, bit d2h);
      int code = d2h ? func_mps[func] : func_mrrs[func];
      return (code >= 2) ? 64'd512 : 64'd128 << code;
    endfunction

    // Position of the first byte of the request that holds position at, for fault addresses
    protected function longint unsigned request_start(int func, bit d2h, addr_t iova,
                                                      longint unsigned at);
      longint unsigned limit = request_limit(func, d2h);
      longint unsigned offset = (iova + at) & (limit - 1);
      return (offset > at) ? 0 : at - offset;
    endfunction

    // Whether the H2D read request that holds position at fails on the host
    protected function bit read_fails(int func, addr_t iova, longint unsigned at,
                                      copy_event_t events[$]);
      longint unsigned first = request_start(func, 0, iova, at);
      foreach (events[e]) begin
        if (events[e].kind inside {FK_CPL_UR, FK_CPL_CA, FK_CPL_POISON, FK_CPL_TIMEOUT} &&
            request_start(func, 0, iova, events[e].pos) == first)
          return 1;
      end
      return 0;
    endfunction

    // Runs the data movement of one descriptor and returns the allowed statuses
    protected function bit [15:0] run_copy(ref_desc desc, addr_t iova, addr_t dev_off,
                                           longint unsigned len, bit shadow);
      int func = desc.func;
      bit d2h = desc.d2h;
      segment_t segments[$];
      copy_event_t events[$];
      longint unsigned pos = 0;
      longint unsigned issue_end;
      longint unsigned aperture_end;
      addr_t base = aperture_base(func);
      longint unsigned size = aperture_size(func);
      bit [15:0] status_set = 0;
      longint unsigned first_pos;
      bit undetermined;

      desc.dest_is_host = d2h;

      // Translate leaf by leaf until the first fault
      while (pos < len) begin
        xlat_result_t tr = translate(func, iova + pos, d2h);
        segment_t segment;
        if (tr.fault != XF_NONE) begin
          events.push_back('{pos, ST_XLAT_FAULT, FK_XLAT, longint'(iova + pos)});
          break;
        end
        segment.pos = pos;
        segment.pa = tr.pa;
        segment.len = (len - pos < tr.room) ? len - pos : tr.room;
        segments.push_back(segment);
        pos += segment.len;
      end
      issue_end = pos;

      // Check the aperture per byte position
      if (dev_off >= size) aperture_end = 0;
      else if (dev_off + len > size || dev_off + len < dev_off) aperture_end = size - dev_off;
      else aperture_end = len;
      // Mask the offset to bits [47:0], because from 2^63 on it is a negative longint, which
      // the fault check takes as any address
      if (aperture_end < issue_end)
        events.push_back('{aperture_end, ST_APERTURE, FK_APERTURE,
                           longint'((dev_off + request_start(func, d2h, iova, aperture_end)) &
                                    64'h0000_ffff_ffff_ffff)});
      if (aperture_end > issue_end) aperture_end = issue_end;

      // Find failing host reads
      if (!d2h) begin
        foreach (segments[s]) begin
          reserved_status_faults(func, segments[s].pa, segments[s].len,
                                 request_limit(func, 0), !shadow);
          foreach (host_errors[e]) begin
            error_range_t range = host_errors[e];
            if (range.kind != HostReserved &&
                overlaps(segments[s].pa, segments[s].len, range.addr, range.len)) begin
              longint unsigned at = segments[s].pos;
              longint unsigned first;
              if (host_errors[e].addr > segments[s].pa) at += host_errors[e].addr - segments[s].pa;
              first = request_start(func, 0, iova, at);
              if (first < segments[s].pos) first = segments[s].pos;
              events.push_back('{at, host_status(range.kind), host_fault(range.kind),
                                 longint'(segments[s].pa + (first - segments[s].pos))});
            end
          end
        end
      end

      // Find failing AXI bursts, widened to whole beats. An H2D request whose host read fails
      // issues no AXI write, so the fault falls to the next request that touches the beats.
      foreach (axi_errors[e]) begin
        addr_t start = axi_errors[e].addr & ~64'h3f;
        addr_t stop = (axi_errors[e].addr + axi_errors[e].len + 63) & ~64'h3f;
        addr_t first = base + dev_off;
        if (overlaps(first, aperture_end, start, stop - start)) begin
          longint unsigned at = (start > first) ? start - first : 0;
          longint unsigned last = (stop - first < aperture_end) ? stop - first : aperture_end;
          while (!d2h && at < last && read_fails(func, iova, at, events)) begin
            int code = func_mrrs[func];
            longint unsigned limit = (code >= 2) ? 64'd512 : 64'd128 << code;
            at += limit - ((iova + at) & (limit - 1));
          end
          if (at < last)
            events.push_back('{at, ST_AXI_ERR, d2h ? FK_AXI_RD : FK_AXI_WR,
                               longint'(dev_off + request_start(func, d2h, iova, at))});
        end
      end

      // Record the destination
      if (d2h) begin
        foreach (segments[s]) add_dest(desc, segments[s].pa, segments[s].len);
        desc.source_addr.push_back(base + dev_off);
        desc.source_len.push_back(aperture_end);
      end else begin
        add_dest(desc, base + dev_off, aperture_end);
        foreach (segments[s]) begin
          desc.source_addr.push_back(segments[s].pa);
          desc.source_len.push_back(segments[s].len);
        end
      end
      undetermined = check_order(desc);
      live.push_back(desc);

      // Move the bytes of a clean copy
      if (events.size() == 0 && !shadow) begin
        foreach (segments[s]) begin
          for (longint unsigned i = 0; i < segments[s].len; i++) begin
            addr_t host_addr = segments[s].pa + i;
            addr_t dev_addr = base + dev_off + segments[s].pos + i;
            if (d2h) begin
              if (dev_unknown.exists(dev_addr)) host_unknown[host_addr] = 1;
              else set_host(host_addr, dev.read8(dev_addr));
            end else begin
              if (host_unknown.exists(host_addr)) dev_unknown[dev_addr] = 1;
              else set_dev(dev_addr, host.read8(host_addr));
            end
          end
        end
        if (undetermined) desc_unknown(desc);
        return 16'(1) << ST_OK;
      end

      // A failed or discarded copy leaves its destination undetermined
      if (shadow) foreach (events[e]) add_fault(func, desc.qnum, events[e].kind, 0, 1);
      else begin
        first_pos = events[0].pos;
        foreach (events[e]) if (events[e].pos < first_pos) first_pos = events[e].pos;
        foreach (events[e]) begin
          status_set[4'(events[e].status)] = 1;
          add_fault(func, desc.qnum, events[e].kind, events[e].pos == first_pos, 1, events[e].addr);

          // Allow later requests of the copy to fail too, each at its own address
          add_fault(func, desc.qnum, events[e].kind, 0, 1);
        end
      end
      desc_unknown(desc);
      return status_set;
    endfunction

    // Queues and descriptors

    protected function void halt_queue(int func, int qnum, status_e error, bit required = 1,
                                       int pos = -1);
      ref_queue state = queues[func][qnum];
      if (state.halted) return;
      state.halted = 1;
      state.error = error;
      halts.push_back(func * QueuesPerFunc + qnum);
      add_fault(func, qnum, FK_QUEUE_HALT, required, 0, longint'(pos));
      if (verbose) $display("[ref] halt f%0d q%0d %s", func, qnum, error.name());
    endfunction

    // Writes the record of the descriptor at the head; returns 0 when its lookup faults
    protected function bit write_record(int func, int qnum, int unsigned cookie,
                                        bit [15:0] status_set, bit irq, ref_desc desc);
      ref_queue state = queues[func][qnum];
      addr_t iova = state.cpl_base + addr_t'(state.head) * 16;
      xlat_result_t tr = translate(func, iova, 1);
      ref_record record;
      int status = 0;
      int choices = 0;

      if (tr.fault != XF_NONE) begin
        add_fault(func, qnum, FK_XLAT, 1, 0, longint'(iova));
        halt_queue(func, qnum, ST_XLAT_FAULT, 1, state.head);
        return 0;
      end

      for (int s = 0; s < 16; s++) begin
        if (status_set[s]) begin
          status = s;
          choices++;
        end
      end

      // Write the record bytes
      record = new();
      record.func = func;
      record.qnum = qnum;
      record.index = state.head;
      record.desc = (desc == null) ? -1 : desc.id;
      record.cookie = cookie;
      record.status_set = status_set;
      record.phase = !state.wrap;
      record.addr = tr.pa;
      record.required = 1;
      for (int i = 0; i < 4; i++) set_host(tr.pa + addr_t'(i), byte'(cookie >> (8 * i)));
      set_host(tr.pa + 4, byte'(record.index));
      set_host(tr.pa + 5, byte'(record.index >> 8));
      set_host(tr.pa + 6, byte'(status));
      if (choices > 1) host_unknown[tr.pa + 6] = 1;
      set_host(tr.pa + 7, byte'(record.phase));
      for (int i = 8; i < 16; i++) set_host(tr.pa + addr_t'(i), 8'h00);
      state.records.push_back(record);
      if (verbose) $display("[ref] record f%0d q%0d index %0d cookie %h statuses %b", func, qnum,
                            record.index, cookie, status_set);

      // Advance the head past the record
      state.head = (state.head + 1) % (1 << state.log2_size);
      if (state.head == 0) state.wrap = !state.wrap;
      if (irq && mixed_mode) begin
        record.irq = 1;
        record.vector = state.vector;
      end else if (irq) begin
        msix_event(func, state.vector, record);
      end
      return 1;
    endfunction

    // Fails the descriptor at the head with a record, then halts the queue
    protected function void fail_descriptor(int func, int qnum, int unsigned cookie,
                                            bit [15:0] status_set, bit irq, ref_desc desc);
      status_e error = ST_OK;
      int pos = queues[func][qnum].head;
      for (int s = 15; s >= 0; s--) if (status_set[s]) error = status_e'(s);
      if (write_record(func, qnum, cookie, status_set, irq, desc))
        halt_queue(func, qnum, error, 1, pos);
    endfunction

    // Runs the descriptor at ring position pos; a shadow run is one the queue discards
    protected function void run_descriptor(int func, int qnum, int pos, bit shadow);
      ref_queue state = queues[func][qnum];
      addr_t iova = state.desc_base + addr_t'(pos) * 32;
      xlat_result_t tr = translate(func, iova, 0);
      int error_kind;
      desc_t fields;
      ref_desc desc;
      bit [15:0] status_set;

      // Fetch
      if (tr.fault != XF_NONE) begin
        add_fault(func, qnum, FK_XLAT, !shadow, 0, longint'(iova));
        if (!shadow) fail_descriptor(func, qnum, 0, 16'(1) << ST_XLAT_FAULT, 0, null);
        return;
      end
      // A fetch read covers whole descriptors, so a reserved status on one descriptor's bytes
      // hits one read
      error_kind = host_read_error(tr.pa, 32);
      reserved_status_faults(func, tr.pa, 32, 32, !shadow);
      if (error_kind != 0) begin
        add_fault(func, qnum, host_fault(error_kind), !shadow);
        if (!shadow) begin
          if (pos % FetchMaxDesc != 0 && state.retired_head != pos)
            refuse($sformatf("fetch error at %h may fail an earlier descriptor of f%0d q%0d",
                             tr.pa, func, qnum));
          fail_descriptor(func, qnum, 0, 16'(1) << host_status(error_kind), 0, null);
        end
        return;
      end
      if (any_unknown(1, tr.pa, 32)) refuse($sformatf("descriptor at %h is undetermined", tr.pa));
      for (int i = 0; i < 32; i++) fields[8*i+:8] = host.read8(tr.pa + addr_t'(i));

      desc = new();
      desc.id = descs.size();
      desc.func = func;
      desc.qnum = qnum;
      desc.d2h = (fields.dir == DIR_D2H);
      desc.fence = fields.fence;
      descs.push_back(desc);

      // Check the descriptor
      if (fields.ctrl_rsvd != 0 || fields.dir > DIR_D2H) begin
        add_fault(func, qnum, FK_DESC, !shadow, 0, longint'(iova));
        if (!shadow)
          fail_descriptor(func, qnum, fields.cookie, 16'(1) << ST_DESC_ERR, fields.irq, desc);
        return;
      end

      // Copy, then retire
      if (fields.length == 0) status_set = 16'(1) << ST_OK;
      else status_set = run_copy(desc, fields.host_iova, fields.dev_off, 64'(fields.length),
                                 shadow);
      if (shadow) return;
      if (status_set == (16'(1) << ST_OK))
        void'(write_record(func, qnum, fields.cookie, status_set, fields.irq, desc));
      else fail_descriptor(func, qnum, fields.cookie, status_set, fields.irq, desc);
    endfunction

    // Runs every position up to the tail; positions after a halt are discarded runs
    protected function void run_queue(int func, int qnum);
      ref_queue state = queues[func][qnum];
      int size = 1 << state.log2_size;
      while (state.fetch != state.tail) begin
        run_descriptor(func, qnum, state.fetch, state.halted);
        state.fetch = (state.fetch + 1) % size;
      end
    endfunction

    protected function void doorbell(int func, int qnum, longint unsigned value, bit [7:0] strobe);
      ref_queue state = queues[func][qnum];
      int tail = int'(value[15:0]);

      if (!state.enabled || tail >= (1 << state.log2_size) || strobe[1:0] != 2'b11) begin
        add_fault(func, qnum, FK_DOORBELL, 1, 0, (strobe == 8'h0f) ? longint'(value[31:0]) : -1);
        return;
      end
      state.tail = tail;
      run_queue(func, qnum);
    endfunction

    protected function void write_queue_ctrl(int func, int qnum, logic [31:0] value);
      ref_queue state = queues[func][qnum];
      bit enable = value[QcEnableBit];

      if (mixed_mode && value[QcRestartBit]) mixed_restart_prep(func, qnum);

      state.log2_size = int'(value[QcLog2SizeLsb+:4]);
      state.vector = int'(value[QcVectorLsb+:MsixVecW]);

      // Enabling starts both rings at position 0 and phase 1, and no record left over from the
      // queue's earlier run can arrive after that
      if (enable && !state.enabled) drop_stale_records(state);
      if (enable && !state.enabled) begin
        state.head = 0;
        state.fetch = 0;
        state.tail = 0;
        state.wrap = 0;
        state.retired_head = 0;
        state.retired_wrap = 0;
        state.halted = 0;
        state.error = ST_OK;
        state.error_also = 0;
        state.restart_desc = -1;
        if (state.log2_size < MinRingLog2 || state.log2_size > MaxRingLog2) begin
          add_fault(func, qnum, FK_DESC, 1);
          halt_queue(func, qnum, ST_DESC_ERR, 0);
        end
      end

      // Disabling stops fetching, so work not yet fetched may never run
      if (!enable && state.enabled) begin
        foreach (state.records[r]) begin
          if (!state.records[r].arrived) record_optional(state.records[r]);
        end
      end
      state.enabled = enable;

      // Restart waits for the discarded work, then runs it again from the head. Keep the earlier
      // ERROR until a record shows the restart ran, because a bus-master clear cancels it before.
      if (value[QcRestartBit] && state.halted) begin
        ref_desc snapshot[$] = live;
        foreach (snapshot[d])
          if (snapshot[d].func == func && snapshot[d].qnum == qnum) retire_unknown(snapshot[d]);
        state.restart_error = state.error;
        state.restart_desc = descs.size();
        state.halted = 0;
        state.error = ST_OK;
        state.error_also = 0;
        state.fetch = state.head;
        run_queue(func, qnum);
      end
    endfunction

    // Teardown

    // A record that may never be written leaves its ring entry and its data undetermined
    protected function void record_optional(ref_record record);
      record.required = 0;
      mark_unknown(1, record.addr, 16);
      if (record.desc >= 0) desc_unknown(descs[record.desc]);
    endfunction

    // A record seen at the host only after teardown began may have had its header and its message
    // accepted on RQ before, so its message uses the vector's entry from before the scrub
    protected function void keep_entry(ref_record record);
      addr_t entry = MsixBase + addr_t'(record.vector * 16);
      if (!record.irq || record.entry_kept) return;
      record.entry_kept = 1;
      record.entry_addr = reg_read(record.func, FuncBar, entry) & ~64'h3;
      record.entry_control = reg_read(record.func, FuncBar, entry + 8);
    endfunction

    // Everything of the function not yet seen at the host may or may not arrive
    protected function void forget_pending(int func);
      ref_desc snapshot[$] = live;
      func_lenient[func] = 1;
      for (int q = 0; q < QueuesPerFunc; q++) begin
        foreach (queues[func][q].records[r]) begin
          if (!queues[func][q].records[r].arrived) begin
            record_optional(queues[func][q].records[r]);
            keep_entry(queues[func][q].records[r]);
          end
        end
      end
      for (int v = 0; v < MsixVectors; v++)
        foreach (msi_exp[func][v][m])
          if (!msi_exp[func][v][m].arrived) msi_exp[func][v][m].required = 0;
      foreach (snapshot[d]) if (snapshot[d].func == func) retire_unknown(snapshot[d]);
      foreach (fault_exp[i]) if (fault_exp[i].func == func) fault_exp[i].required = 0;
    endfunction

    protected function void scrub(int func);
      longint unsigned keys[$];
      forget_pending(func);
      for (int q = 0; q < QueuesPerFunc; q++) begin
        ref_record keep[$] = queues[func][q].records;
        queues[func][q] = new();
        queues[func][q].records = keep;
        bme_halted[func][q] = 0;
      end
      foreach (regs[k])
        if ((k >> 24) == longint'(func) && ((k >> 20) & 15) == longint'(FuncBar)) keys.push_back(k);
      foreach (keys[k]) regs.delete(keys[k]);
      pending[func] = 0;
      pending_unsure[func] = 0;
      for (int v = 0; v < MsixVectors; v++) pending_record[func][v] = null;
      fault_status_required[func] = 0;
      fault_status_allowed[func] = 0;
    endfunction

    // Whether a restart of the queue may still wait for BUSY, with no record of its run seen
    protected function bit restart_unconfirmed(int func, int qnum);
      int first = queues[func][qnum].restart_desc;
      if (first < 0) return 0;
      for (int d = first; d < descs.size(); d++)
        if (descs[d].func == func && descs[d].qnum == qnum && descs[d].retired) return 0;
      return 1;
    endfunction

    // A cancelled restart leaves the queue halted with its earlier ERROR and no halt fault
    protected function void bme_halt(int func, int qnum, bit unconfirmed);
      ref_queue state = queues[func][qnum];
      if (state.halted) add_fault(func, qnum, FK_QUEUE_HALT, 0);
      else halt_queue(func, qnum, ST_GATE_DROP, !unconfirmed);
      if (unconfirmed) begin
        state.error_also[4'(state.restart_error)] = 1;
        state.error_also[4'(ST_GATE_DROP)] = 1;
      end
      state.restart_desc = -1;
    endfunction

    // Bus-master clear halts the queues at the last record that reached the host
    protected function void bus_master_clear(int func);
      bit unconfirmed[QueuesPerFunc];
      for (int q = 0; q < QueuesPerFunc; q++) unconfirmed[q] = restart_unconfirmed(func, q);
      forget_pending(func);

      // Allow queued requests to be dropped at the gate, messages with queue 0
      add_fault(func, 0, FK_GATE_DROP, 0, 1);
      for (int q = 0; q < QueuesPerFunc; q++) begin
        ref_queue state = queues[func][q];
        ref_record keep[$];
        if (!state.enabled) continue;
        foreach (state.records[r]) if (state.records[r].arrived) keep.push_back(state.records[r]);
        state.records = keep;
        state.head = state.retired_head;
        state.wrap = state.retired_wrap;
        state.fetch = state.tail;
        add_fault(func, q, FK_GATE_DROP, 0, 1);
        bme_halt(func, q, unconfirmed[q]);
      end
    endfunction

    function void flr(int func);
      if (func == 0) begin
        for (int f = 0; f < NumFunc; f++) if (func_enabled(f)) scrub(f);
      end else if (func_enabled(func)) begin
        scrub(func);
      end
    endfunction

    function void vf_enable(bit enable, int count);
      for (int f = 1; f < NumFunc; f++) begin
        bit now = enable && f <= count;
        if (func_enabled(f) && !now) scrub(f);
      end
      vf_enabled = enable;
      num_vfs = count;
    endfunction

    // MPS and MRRS change how a copy is split, which changes nothing the model predicts
    function void sideband(int func, bit bme, bit mse, bit msix_en, bit msix_mask, int mps_code,
                           int mrrs_code);
      if (mixed_mode && (msix_en != func_msix_en[func] || msix_mask != func_msix_mask[func]))
        mixed_mask_change(func);
      if (func_bme[func] && !bme && func_enabled(func)) begin
        if (mixed_mode) mixed_bus_master_clear(func);
        else bus_master_clear(func);
      end
      func_bme[func] = bme;
      func_mse[func] = mse;
      func_msix_en[func] = msix_en;
      func_msix_mask[func] = msix_mask;
      func_mps[func] = mps_code;
      func_mrrs[func] = mrrs_code;
      deliver_pending(func);
      if (mixed_mode) mixed_deliver_unsure(func);
    endfunction

    // MMIO

    // Keeps only the implemented bits of a stored word
    protected function longint unsigned func_word_mask(addr_t word);
      if (word < QueueRegEnd) begin
        case (word[5:0])
          QrDescBase, QrCplBase: return 64'hffff_ffff_ffff_ff00;
          QrCtrl: return 64'h0000_0000_0000_0ff1;
          default: return 0;
        endcase
      end
      if (word >= MsixBase && word < MsixEnd)
        return word[3] ? 64'h0000_0001_ffff_ffff : 64'hffff_ffff_ffff_fffc;
      return 0;
    endfunction

    protected function longint unsigned mgmt_word_mask(addr_t word);
      if (word >= MgmtFuncBase && word < MgmtFuncEnd) begin
        case (word[5:0])
          MfWeight: return 64'h00ff_00ff_0000_00ff;
          MfLineQuota: return 64'h0000_0000_07ff_07ff;
          MfAperBase, MfAperSize: return 64'h0000_ffff_ffff_f000;
          MfXlatRoot: return 64'h000f_ffff_ffff_f000;
          MfXlatCtrl: return 64'h0000_0000_ffff_ff01;
          default: return 0;
        endcase
      end
      if (word[15:0] == MgCplTimeout) return 64'h0000_0000_0000_ffff;
      if (word[15:0] == MgInvAddr) return 64'hffff_ffff_ffff_f000;
      if (word[15:0] == MgPfVector) return 64'h0000_0000_0000_1f1f;
      return 0;
    endfunction

    // Queue that a refused write names, 0 outside the queue registers
    protected function int mmio_queue(int bar, addr_t word);
      if (bar != FuncBar || word >= QueueRegEnd) return 0;
      if (word[5:0] >= 6'h20) return 0;
      return int'(word / addr_t'(FnQueueStride));
    endfunction

    protected function bit func_word_mapped(addr_t word);
      if (word < QueueRegEnd) return word[5:0] < 6'h20;
      if (word >= DoorbellBase && word < DoorbellEnd) return 1;
      if (word >= MsixBase && word < MsixEnd) return 1;
      return word[15:0] == FnMsixPba || word[15:0] == FnFault || word[15:0] == FnInfo;
    endfunction

    protected function bit mgmt_word_mapped(addr_t word);
      if (word >= MgmtFuncBase && word < MgmtFuncEnd) return word[5:0] != 6'h38;
      return word[15:0] == MgId || word[15:0] == MgCplTimeout || word[15:0] == MgInvAddr ||
             word[15:0] == MgInvCmd || word[15:0] == MgFaultLog || word[15:0] == MgFaultOverflow ||
             word[15:0] == MgPfVector;
    endfunction

    protected function void clear_fault_status(int func, logic [31:0] bits);
      fault_status_required[func] &= ~bits[14:0];
      fault_status_allowed[func] &= ~bits[14:0];
    endfunction

    protected function void func_bar_write(int func, addr_t word, longint unsigned value,
                                           bit [7:0] strobe);
      if (word < QueueRegEnd) begin
        int qnum = int'(word / addr_t'(FnQueueStride));
        ref_queue state = queues[func][qnum];
        case (word[5:0])
          QrDescBase: state.desc_base = value;
          QrCplBase: state.cpl_base = value;
          QrCtrl: if (strobe[3:0] != 0) write_queue_ctrl(func, qnum, value[31:0]);
          default: ;
        endcase
      end else if (word >= DoorbellBase && word < DoorbellEnd && strobe[3:0] != 0) begin
        doorbell(func, int'((word - DoorbellBase) / addr_t'(FnDoorbellStride)), value, strobe);
      end else if (word >= MsixBase && word < MsixEnd) begin
        // Unmasking a vector delivers its pending message
        if (mixed_mode && word[3] && strobe[4]) mixed_mask_change(func);
        if (word[3] && strobe[4]) deliver_pending(func);
        if (mixed_mode && word[3] && strobe[4]) mixed_deliver_unsure(func);
      end else if (word[15:0] == FnFault && strobe[3:0] != 0) begin
        clear_fault_status(func, value[31:0]);
      end
    endfunction

    protected function void mgmt_bar_write(addr_t word, longint unsigned value, bit [7:0] strobe);
      if (word[15:0] == MgInvCmd && strobe[3:0] != 0) invalidate(value[31:0]);
      if (word >= MgmtFuncBase && word < MgmtFuncEnd && word[5:0] == MfFault && strobe[3:0] != 0)
        clear_fault_status(int'((word - MgmtFuncBase) / addr_t'(MgFuncStride)), value[31:0]);
    endfunction

    // Translation changes need no action here because the model always walks the current tables
    protected function void invalidate(logic [31:0] command);
      longint unsigned vector = reg_read(0, MgmtBar, addr_t'(MgPfVector));
      if (verbose) $display("[ref] invalidation %h", command);
      if (vector[4]) msix_event(0, int'(vector[3:0]), null);
    endfunction

    function void mmio_write(int func, int bar, longint unsigned offset, longint unsigned data,
                             int nbytes);
      addr_t word = offset & ~64'h7;
      int lane = int'(offset & 7);
      longint unsigned mask = (nbytes >= 8) ? 64'hffff_ffff_ffff_ffff : (64'd1 << (8 * nbytes)) - 1;
      longint unsigned written;
      longint unsigned value;
      longint unsigned keep;
      bit [7:0] strobe = 8'((32'd1 << nbytes) - 1) << lane;
      bit mapped;

      if (nbytes == 0) return;

      // Refuse writes the block does not take
      if (bar == FuncBar) mapped = func_word_mapped(word);
      else mapped = bar == MgmtBar && func == 0 && mgmt_word_mapped(word);
      if (!func_enabled(func) || !func_mse[func] || !mapped || lane + nbytes > 8) begin
        int qnum = mmio_queue(bar, word);
        add_fault(func, qnum, FK_MMIO, 1, 0, longint'(offset));
        return;
      end

      // Merge the written bytes into the implemented bits
      written = (data & mask) << (8 * lane);
      value = reg_read(func, bar, word);
      value = (value & ~(mask << (8 * lane))) | written;
      keep = (bar == FuncBar) ? func_word_mask(word) : mgmt_word_mask(word);
      reg_store(func, bar, word, value & keep);

      // Act on the written value, including write-only and clear bits
      value = (value & keep) | written;
      if (bar == FuncBar) func_bar_write(func, word, value, strobe);
      else mgmt_bar_write(word, value, strobe);
    endfunction

    // Injected errors

    function void host_error(longint unsigned addr, longint unsigned len, int kind);
      if ((addr & 3) != 0 || (len & 3) != 0)
        $display("[ref] WARNING host error range %h+%0d is not dword aligned", addr, len);
      host_errors.push_back('{addr, len, kind});
    endfunction

    function void host_error_clear();
      host_errors.delete();
    endfunction

    function void axi_error(longint unsigned addr, longint unsigned len);
      axi_errors.push_back('{addr, len, 0});
    endfunction

    function void axi_error_clear();
      axi_errors.delete();
    endfunction

    // Adds a fault the testbench provokes itself, such as a stray completion
    function void expect_fault(int func, int qnum, int kind, bit required);
      add_fault(func, qnum, fault_kind_e'(kind), required);
    endfunction

    // Queries

    // The record ring of a queue was mapped elsewhere after its doorbell. Records still to come
    // go where the current tables put them, and the old place is left undetermined. With
    // old_allowed a record may still use the leaf cached before the invalidation completes, so it
    // is taken at either place and the new place is left undetermined too.
    function void record_ring_moved(int func, int qnum, bit old_allowed);
      ref_queue state = queues[func][qnum];
      foreach (state.records[r]) begin
        ref_record record = state.records[r];
        xlat_result_t tr;
        if (record.arrived) continue;
        tr = translate(func, state.cpl_base + addr_t'(record.index) * 16, 1);
        if (tr.fault != XF_NONE || tr.pa == record.addr) continue;
        for (int i = 0; i < 16; i++) begin
          set_host(tr.pa + addr_t'(i), host.read8(record.addr + addr_t'(i)));
          if (host_unknown.exists(record.addr + addr_t'(i))) host_unknown[tr.pa + addr_t'(i)] = 1;
        end
        mark_unknown(1, record.addr, 16);
        if (old_allowed) mark_unknown(1, tr.pa, 16);
        record.old_addr = record.addr;
        record.old_allowed = old_allowed;
        record.addr = tr.pa;
        if (verbose) $display("[ref] record f%0d q%0d index %0d moved from %h to %h", func, qnum,
                              record.index, record.old_addr, record.addr);
      end
    endfunction

    function bit queue_halted(int func, int qnum);
      return queues[func][qnum].halted;
    endfunction

    function int queue_head(int func, int qnum);
      return queues[func][qnum].head;
    endfunction

    // QR_STATUS with BUSY left clear, because it depends on timing
    function int unsigned queue_status(int func, int qnum);
      ref_queue state = queues[func][qnum];
      return {16'h0, state.error, 7'h0, state.halted};
    endfunction

    // ERROR values the design may show for the queue
    function bit queue_error_allowed(int func, int qnum, int code);
      ref_queue state = queues[func][qnum];
      return code == int'(state.error) || (code < 16 && state.error_also[code]);
    endfunction

    // Splits an MG_FAULT_LOG value; an empty log gives kind -1
    function ref_fault_t decode_fault(longint unsigned entry);
      ref_fault_t fault;
      fault.kind = entry[15] ? int'(entry[3:0]) : -1;
      fault.func = int'(entry[9:4]);
      fault.qnum = int'(entry[13:10]);
      fault.addr = 64'(entry[63:16]);
      return fault;
    endfunction

    // Every kind the model requires is set, and nothing it rules out
    function int check_fault_status(int func, int unsigned status);
      bit [14:0] bits = status[14:0];
      bit [14:0] missing = fault_status_required[func] & ~bits;
      bit [14:0] extra = bits & ~fault_status_allowed[func];
      if (func_lenient[func]) extra = 0;
      if (missing != 0 || extra != 0) begin
        $display("[ref] ERROR fault status of f%0d: %h, missing %h, unexpected %h", func, bits,
                 missing, extra);
        return 1;
      end
      return 0;
    endfunction

    function int halt_count();
      return halts.size();
    endfunction

    function int refused();
      return refusals;
    endfunction

    // Checks

    protected function int compare_mem(bsp_mem expected, bsp_mem actual, input string label,
                                       ref bit unknown[addr_t]);
      addr_t list[$];
      int mismatches = 0;
      int skipped = 0;

      // Compare every predicted byte
      expected.addresses(list);
      foreach (list[i]) begin
        addr_t a = list[i];
        if (unknown.exists(a)) begin
          skipped++;
          continue;
        end
        if (actual.read8(a) != expected.read8(a)) begin
          if (mismatches < PrintLimit)
            $display("[ref] %s mismatch at %h: expected %h, got %h", label, a, expected.read8(a),
                     actual.read8(a));
          mismatches++;
        end
      end

      // Flag bytes written where nothing was predicted
      actual.addresses(list);
      foreach (list[i]) begin
        addr_t a = list[i];
        if (expected.written(a) || unknown.exists(a)) continue;
        if (actual.read8(a) != 0) begin
          if (mismatches < PrintLimit)
            $display("[ref] %s stray write at %h: %h", label, a, actual.read8(a));
          mismatches++;
        end
      end

      if (skipped != 0) $display("[ref] %s: %0d undetermined bytes skipped", label, skipped);
      $display("[ref] %s: %0d mismatches", label, mismatches);
      return mismatches;
    endfunction

    function int check_host(bsp_mem actual);
      return compare_mem(host, actual, "host", host_unknown);
    endfunction

    function int check_dev(bsp_mem actual);
      return compare_mem(dev, actual, "device", dev_unknown);
    endfunction

    // Compares one record and the data of its descriptor on arrival
    function int check_record_arrival(int func, longint unsigned addr, bsp_mem host_actual,
                                      bsp_mem dev_actual, bytes_t record_bytes = {});
      ref_record found;
      ref_desc desc;
      int mismatches = 0;

      // Find the queue whose next record goes there
      for (int q = 0; q < QueuesPerFunc && found == null; q++) begin
        foreach (queues[func][q].records[r]) begin
          ref_record record = queues[func][q].records[r];
          if (record.arrived) continue;
          if (record.addr == addr || (record.old_allowed && record.old_addr == addr)) begin
            found = record;
            for (int skip = 0; skip < r; skip++) queues[func][q].records[skip].arrived = 1;
          end
          if (found != null || record.required) break;
        end
      end
      if (found == null) begin
        $display("[ref] ERROR unexpected record from f%0d at %h", func, addr);
        return 1;
      end
      found.arrived = 1;
      if (mixed_mode && found.irq) mixed_record_event(func, found);
      begin
        ref_queue state = queues[func][found.qnum];

        // Keep only records still to come, so that searches stay short
        while (state.records.size() != 0 && state.records[0].arrived)
          void'(state.records.pop_front());
        state.retired_head = (found.index + 1) % (1 << state.log2_size);
        state.retired_wrap = (state.retired_head == 0) ? found.phase : !found.phase;
      end

      // Compare the record itself
      if (record_bytes.size() == 16) begin
        int unsigned cookie = {record_bytes[3], record_bytes[2], record_bytes[1], record_bytes[0]};
        int index = int'({record_bytes[5], record_bytes[4]});
        int status = int'(record_bytes[6]);
        bit phase = record_bytes[7][0];
        if (cookie != found.cookie || index != found.index || phase != found.phase ||
            status > 15 || !found.status_set[status]) begin
          $display("[ref] ERROR record f%0d q%0d: got cookie %h index %0d status %h phase %0d",
                   func, found.qnum, cookie, index, status, phase);
          $display("[ref]   expected cookie %h index %0d statuses %b phase %0d", found.cookie,
                   found.index, found.status_set, found.phase);
          mismatches++;
        end
      end

      if (found.desc < 0) return mismatches;
      desc = descs[found.desc];
      desc.retired = 1;
      if (!desc.unknown_result)
        mismatches += check_owned_bytes(desc, found, host_actual, dev_actual);
      release_desc(desc);
      return mismatches;
    endfunction

    protected function int check_owned_bytes(ref_desc desc, ref_record found, bsp_mem host_actual,
                                             bsp_mem dev_actual);
      int mismatches = 0;
      addr_t later_addr[$];
      longint unsigned later_len[$];

      // Skip bytes that a later copy still in flight writes again
      foreach (live[i]) begin
        if (live[i].id <= desc.id || live[i].dest_is_host != desc.dest_is_host) continue;
        foreach (live[i].dest_addr[j]) begin
          bit meets = 0;
          foreach (desc.dest_addr[k])
            if (overlaps(desc.dest_addr[k], desc.dest_len[k], live[i].dest_addr[j],
                         live[i].dest_len[j]))
              meets = 1;
          if (!meets) continue;
          later_addr.push_back(live[i].dest_addr[j]);
          later_len.push_back(live[i].dest_len[j]);
        end
      end

      // Every other byte of the copy must be in place
      foreach (desc.dest_addr[i]) begin
        for (longint unsigned b = 0; b < desc.dest_len[i]; b++) begin
          addr_t a = desc.dest_addr[i] + b;
          bit rewritten = 0;
          byte unsigned expected;
          byte unsigned actual;
          foreach (later_addr[j]) if (overlaps(a, 1, later_addr[j], later_len[j])) rewritten = 1;
          if (rewritten) continue;
          if (desc.dest_is_host) begin
            if (host_unknown.exists(a)) continue;
            expected = host.read8(a);
            actual = host_actual.read8(a);
          end else begin
            if (dev_unknown.exists(a)) continue;
            expected = dev.read8(a);
            actual = dev_actual.read8(a);
          end
          if (actual != expected) begin
            if (mismatches < PrintLimit)
              $display("[ref] ERROR record f%0d q%0d index %0d before its %s byte %h", found.func,
                       found.qnum, found.index, desc.dest_is_host ? "host" : "device", a);
            mismatches++;
          end
        end
      end
      return mismatches;
    endfunction

    // A PF fault event goes out when an entry goes into an empty log, which depends on when the
    // log is read, so up to one event per fault raised is accepted
    protected function bit fault_event_message(addr_t addr, int unsigned data);
      longint unsigned vector = reg_read(0, MgmtBar, addr_t'(MgPfVector));
      addr_t entry = MsixBase + addr_t'(vector[11:8]) * 16;
      longint unsigned control = reg_read(0, FuncBar, entry + 8);
      xlat_result_t tr = translate(0, reg_read(0, FuncBar, entry) & ~64'h3, 1);
      if (!vector[12] || fault_events == 0 || tr.fault != XF_NONE) return 0;
      if (tr.pa != addr || control[31:0] != data) return 0;
      fault_events--;
      return 1;
    endfunction

    function int check_msi(int func, longint unsigned addr, int unsigned data);
      bit early = 0;
      if (match_required_msi(func, addr, data)) return 0;
      for (int v = 0; v < MsixVectors; v++) begin
        foreach (msi_exp[func][v][m]) begin
          ref_msi msi = msi_exp[func][v][m];
          if (msi.arrived || msi.addr != addr || msi.data != data) continue;
          if (msi.record != null && !msi.record.arrived) begin
            early = 1;
            continue;
          end
          msi.arrived = 1;
          while (msi_exp[func][v].size() != 0 && msi_exp[func][v][0].arrived)
            void'(msi_exp[func][v].pop_front());
          return 0;
        end
      end
      if (func == 0 && fault_event_message(addr, data)) return 0;
      if (early) $display("[ref] ERROR MSI of f%0d at %h came before its record", func, addr);
      else $display("[ref] ERROR unexpected MSI of f%0d at %h data %h", func, addr, data);
      return 1;
    endfunction

    protected function string fault_key(int func, int qnum, int kind, longint addr);
      if (addr < 0) return $sformatf("%0d/%0d/%0d/*", func, qnum, kind);
      return $sformatf("%0d/%0d/%0d/%h", func, qnum, kind, addr);
    endfunction

    // Compares the faults read back since the last call, with counts checked only where fixed
    function int check_faults(ref_fault_t observed[$], int unsigned overflow = 0);
      int mismatches = 0;
      int min_count[string];
      bit open_count[string];
      int seen[string];

      foreach (fault_exp[i]) begin
        ref_fault_exp entry = fault_exp[i];
        string key = fault_key(entry.func, entry.qnum, int'(entry.kind), entry.addr);
        if (!min_count.exists(key)) begin
          min_count[key] = 0;
          open_count[key] = 0;
        end
        if (fault_exp[i].required) min_count[key]++;
        if (!fault_exp[i].required || fault_exp[i].repeatable) open_count[key] = 1;
      end

      // Match every observed fault, to a required expectation still short of its count first, then
      // to an optional one, from the exact address to any address to any queue
      foreach (observed[i]) begin
        ref_fault_t fault = observed[i];
        string keys[3];
        string key;
        bit found = 0;
        keys[0] = fault_key(fault.func, fault.qnum, fault.kind, longint'(fault.addr));
        keys[1] = fault_key(fault.func, fault.qnum, fault.kind, -1);
        keys[2] = fault_key(fault.func, NoQueue, fault.kind, -1);
        key = keys[0];
        foreach (keys[k]) begin
          int got = seen.exists(keys[k]) ? seen[keys[k]] : 0;
          if (!found && min_count.exists(keys[k]) && got < min_count[keys[k]]) begin
            key = keys[k];
            found = 1;
          end
        end
        foreach (keys[k]) begin
          if (!found && min_count.exists(keys[k]) && open_count[keys[k]]) begin
            key = keys[k];
            found = 1;
          end
        end
        if (!seen.exists(key)) seen[key] = 0;
        seen[key]++;
        if (min_count.exists(key) && (open_count[key] || seen[key] <= min_count[key])) continue;
        if (func_lenient[observed[i].func]) continue;
        $display("[ref] ERROR unexpected fault f%0d q%0d kind %0d", observed[i].func,
                 observed[i].qnum, observed[i].kind);
        mismatches++;
      end

      // Find missing faults, unless entries were lost to overflow
      foreach (min_count[key]) begin
        int got = seen.exists(key) ? seen[key] : 0;
        if (got < min_count[key] && overflow == 0) begin
          $display("[ref] ERROR missing fault %s (func/queue/kind/address): %0d of %0d", key, got,
                   min_count[key]);
          mismatches += min_count[key] - got;
        end
      end

      fault_exp.delete();
      foreach (func_lenient[f]) func_lenient[f] = 0;
      $display("[ref] faults: %0d observed, %0d overflowed, %0d mismatches", observed.size(),
               overflow, mismatches);
      return mismatches;
    endfunction

    // Every required record and message arrived, and the model took every case
    function int final_check();
      int missing = 0;
      for (int f = 0; f < NumFunc; f++) begin
        for (int q = 0; q < QueuesPerFunc; q++) begin
          foreach (queues[f][q].records[r]) begin
            ref_record record = queues[f][q].records[r];
            if (record.required && !record.arrived) begin
              if (missing < PrintLimit)
                $display("[ref] ERROR missing record f%0d q%0d index %0d", f, q, record.index);
              missing++;
            end
          end
        end
        for (int v = 0; v < MsixVectors; v++) begin
          foreach (msi_exp[f][v][m]) begin
            if (msi_exp[f][v][m].required && !msi_exp[f][v][m].arrived) begin
              if (missing < PrintLimit) $display("[ref] ERROR missing MSI f%0d vector %0d", f, v);
              missing++;
            end
          end
        end
      end
      $display("[ref] final: %0d missing, %0d refused", missing, refusals);
      return missing + refusals;
    endfunction

    // Mixed traffic

    // A message of a record that arrived close to a mask change, or after teardown began, may or
    // may not be sent, and may leave its pending bit either way
    protected function void mixed_record_event(int func, ref_record record);
      int vector = record.vector;
      bit racing = now < mask_stamp[func] + race_window;
      if (racing || !record.required) begin
        pending_unsure[func][vector] = 1;
        mixed_send_msi(func, vector, record, 0);
        return;
      end
      if (!func_msix_en[func]) return;
      if (func_msix_mask[func] || vector_masked(func, vector)) begin
        if (!pending[func][vector]) pending_record[func][vector] = record;
        pending[func][vector] = 1;
        return;
      end
      mixed_send_msi(func, vector, record, 1);
    endfunction

    protected function void mixed_send_msi(int func, int vector, ref_record record, bit required);
      addr_t entry = MsixBase + addr_t'(vector * 16);
      addr_t addr = reg_read(func, FuncBar, entry) & ~64'h3;
      longint unsigned control = reg_read(func, FuncBar, entry + 8);
      xlat_result_t tr;
      ref_msi msi;

      // Use the entry kept at teardown
      if (record != null && record.entry_kept) begin
        addr = record.entry_addr;
        control = record.entry_control;
      end

      tr = translate(func, addr, 1);
      if (tr.fault != XF_NONE) begin
        add_fault(func, 0, FK_MSIX_XLAT, required, 0, longint'(addr));
        return;
      end

      // Teardown sends nothing, and a message queued before it may be dropped at the gate
      if (!func_bme[func]) begin
        add_fault(func, 0, FK_GATE_DROP, 0, 1);
        return;
      end
      mark_unknown(1, tr.pa, 4);
      msi = new();
      msi.func = func;
      msi.vector = vector;
      msi.addr = tr.pa;
      msi.data = control[31:0];
      msi.record = record;
      msi.required = required;
      msi_exp[func][vector].push_back(msi);
      if (verbose)
        $display("[ref] msi f%0d v%0d addr %h data %h%s", func, vector, tr.pa, control[31:0],
                 required ? "" : " (optional)");
    endfunction

    // A message still forming, for example waiting for its translation, may turn into a pending
    // bit when a mask is set meanwhile, so every message of the function not yet seen becomes
    // optional and its pending bit uncertain
    protected function void mixed_mask_change(int func);
      mask_stamp[func] = now;
      for (int v = 0; v < MsixVectors; v++) begin
        foreach (msi_exp[func][v][m]) begin
          if (msi_exp[func][v][m].arrived || !msi_exp[func][v][m].required) continue;
          msi_exp[func][v][m].required = 0;
          pending_unsure[func][v] = 1;
        end
      end
    endfunction

    // An unmask may deliver a pending bit that the model is not sure of
    protected function void mixed_deliver_unsure(int func);
      if (!func_msix_en[func] || func_msix_mask[func] || !func_bme[func]) return;
      for (int v = 0; v < MsixVectors; v++) begin
        if (pending_unsure[func][v] && !vector_masked(func, v)) begin
          pending_unsure[func][v] = 0;
          mixed_send_msi(func, v, null, 0);
        end
      end
    endfunction

    // Records already accepted on RQ when bus mastering drops still arrive, so the queue keeps
    // them and takes its restart position from the last one that did
    protected function void mixed_bus_master_clear(int func);
      bit unconfirmed[QueuesPerFunc];
      for (int q = 0; q < QueuesPerFunc; q++) unconfirmed[q] = restart_unconfirmed(func, q);
      forget_pending(func);
      add_fault(func, 0, FK_GATE_DROP, 0, 1);
      for (int q = 0; q < QueuesPerFunc; q++) begin
        ref_queue state = queues[func][q];
        if (!state.enabled) continue;
        state.fetch = state.tail;
        bme_halted[func][q] = 1;
        add_fault(func, q, FK_GATE_DROP, 0, 1);
        bme_halt(func, q, unconfirmed[q]);
      end
    endfunction

    // Records that teardown left optional can no longer arrive once the queue is enabled again
    protected function void drop_stale_records(ref_queue state);
      ref_record keep[$];
      foreach (state.records[r])
        if (state.records[r].required && !state.records[r].arrived) keep.push_back(state.records[r]);
      state.records = keep;
    endfunction

    protected function void mixed_restart_prep(int func, int qnum);
      ref_queue state = queues[func][qnum];
      ref_record keep[$];
      if (!bme_halted[func][qnum] || !state.halted) return;
      bme_halted[func][qnum] = 0;
      foreach (state.records[r]) if (state.records[r].arrived) keep.push_back(state.records[r]);
      state.records = keep;
      state.head = state.retired_head;
      state.wrap = state.retired_wrap;
    endfunction

    // Messages of one vector look alike, so a message that an optional and a required expectation
    // both fit goes to the required one
    protected function bit match_required_msi(int func, longint unsigned addr, int unsigned data);
      for (int v = 0; v < MsixVectors; v++) begin
        foreach (msi_exp[func][v][m]) begin
          ref_msi msi = msi_exp[func][v][m];
          if (msi.arrived || !msi.required || msi.addr != addr || msi.data != data) continue;
          if (msi.record != null && !msi.record.arrived) continue;
          msi.arrived = 1;
          while (msi_exp[func][v].size() != 0 && msi_exp[func][v][0].arrived)
            void'(msi_exp[func][v].pop_front());
          return 1;
        end
      end
      return 0;
    endfunction

    // Required messages that have not arrived
    function int mixed_messages_owed();
      int owed = 0;
      for (int f = 0; f < NumFunc; f++)
        for (int v = 0; v < MsixVectors; v++)
          foreach (msi_exp[f][v][m])
            if (msi_exp[f][v][m].required && !msi_exp[f][v][m].arrived) owed++;
      return owed;
    endfunction

    // Required records of a queue that have not arrived
    function int mixed_records_owed(int func, int qnum);
      int owed = 0;
      foreach (queues[func][qnum].records[r])
        if (queues[func][qnum].records[r].required && !queues[func][qnum].records[r].arrived)
          owed++;
      return owed;
    endfunction

    // Pending bits the model is sure of
    function bit [MsixVectors-1:0] mixed_pba_known(int func);
      return ~pending_unsure[func];
    endfunction

    // Fresh stimulus makes bytes known again
    function void mixed_known(bit is_host, addr_t addr, longint unsigned len);
      for (longint unsigned i = 0; i < len; i++) begin
        if (is_host && host_unknown.exists(addr + i)) host_unknown.delete(addr + i);
        if (!is_host && dev_unknown.exists(addr + i)) dev_unknown.delete(addr + i);
      end
    endfunction

  endclass

endpackage
