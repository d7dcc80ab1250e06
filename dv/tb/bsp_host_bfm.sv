// Host transaction layer model

module bsp_host_bfm
  import bsp_pkg::*;
  import bsp_mem_pkg::*;
  import bsp_tb_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  logic                    rq_hdr_valid_i,
  output logic                    rq_hdr_ready_o,
  input  hdr_t                    rq_hdr_i,
  input  func_t                   rq_hdr_func_i,
  input  logic                    rq_data_valid_i,
  output logic                    rq_data_ready_o,
  input  data_t                   rq_data_i,
  input  lanes_t                  rq_data_dw_en_i,
  input  logic                    rq_data_last_i,

  output logic                    rc_valid_o,
  input  logic                    rc_ready_i,
  output logic                    rc_sop_o,
  output logic                    rc_eop_o,
  output hdr_t                    rc_hdr_o,
  output func_t                   rc_func_o,
  output lanes_t                  rc_dw_en_o,
  output data_t                   rc_data_o,

  input  logic                    sb_vf_enable_i,
  input  logic [15:0]             sb_num_vfs_i,
  input  func_mask_t              sb_bme_i,
  input  logic [NumFunc-1:0][2:0] sb_mps_i,
  input  logic [NumFunc-1:0][2:0] sb_mrrs_i
);

  // Knobs
  int unsigned latency = 600;
  int unsigned latency_jitter = 0;
  int unsigned split_bytes = 64;
  int unsigned hdr_stall_pct = 0;
  int unsigned data_stall_pct = 0;
  int unsigned rc_gap_pct = 0;
  bit reorder = 1;
  bit check_reads = 1;

  bsp_rng rng = new(1);
  bit trace = 0;

  // Host ranges answered after their own latency, without jitter
  typedef struct {
    addr_t base;
    addr_t size;
    int unsigned latency;
  } latency_range_t;

  latency_range_t latency_ranges[$];

  function automatic void range_latency(addr_t base, addr_t size, int unsigned cycles);
    latency_ranges.push_back('{base, size, cycles});
  endfunction

  initial trace = $test$plusargs("TRACE_RQ");

  function automatic void set_seed(int unsigned value);
    rng = new(value * 7 + 3);
  endfunction

  // One completion TLP as beats
  typedef struct {
    hdr_t hdr;
    int func;
    lanes_t dw_en[$];
    data_t data[$];
    int bytes;
  } cpl_tlp_t;

  typedef struct {
    int tag;
    int func;
    addr_t start;
    int bytes;
    longint unsigned ready_cycle;
    longint unsigned accept_cycle;
    int unsigned writes_ahead;
  } host_read_t;

  host_read_t reads[$];
  cpl_tlp_t read_cpls[int][$];
  bit tag_busy[int];

  // Reads wait here until every posted write accepted before them has landed
  host_read_t held_reads[$];
  int unsigned write_headers;
  int unsigned writes_landed;

  // Writes waiting for their payload
  typedef struct {
    hdr_t hdr;
    int func;
    int beats;
  } host_write_t;

  host_write_t writes[$];

  typedef struct {
    data_t data;
    lanes_t dw_en;
    logic last;
  } host_beat_t;

  host_beat_t beats[$];

  // Sideband history for the gate check
  longint unsigned bme_low_since[NumFunc];
  longint unsigned enabled_last[NumFunc];
  longint unsigned offered_at;
  int unsigned bad_tlps;
  int unsigned dropped_reads;
  int unsigned reads_seen;
  int unsigned writes_seen;

  // Reads and writes as accepted, reads with their tags
  typedef struct {
    int tag;
    int func;
    addr_t start;
    int bytes;
    longint unsigned cycle;
  } read_note_t;

  read_note_t read_log[$];
  read_note_t write_log[$];

  // One armed read whose completions are held back and sent late
  typedef struct {
    cpl_tlp_t tlp;
    longint unsigned send_cycle;
  } late_cpl_t;

  addr_t late_base;
  addr_t late_size = 0;
  longint unsigned late_delay;
  late_cpl_t late_cpls[$];
  int unsigned late_sent;

  // Header cycles of reads that the host lets time out, by function
  longint unsigned timeout_log[int][$];

  // Cycle of each function's latest request header
  longint unsigned request_cycle[int];

  // Payload bytes moved per function since reset, reads and writes
  longint unsigned read_total[int];
  longint unsigned write_total[int];

  // One table read to watch, found by its table address
  addr_t watch_base;
  addr_t watch_size = 0;
  int watch_tag = -1;
  longint unsigned watch_accept;
  longint unsigned watch_done;
  event watch_seen;

  // Drop everything in flight, as the controller does on reset
  function automatic void drop_pending();
    reads.delete();
    read_cpls.delete();
    tag_busy.delete();
    held_reads.delete();
    write_headers = 0;
    writes_landed = 0;
    writes.delete();
    beats.delete();
    late_cpls.delete();
    timeout_log.delete();
    read_total.delete();
    write_total.delete();
    request_cycle.delete();
    watch_tag = -1;
  endfunction

  function automatic bit func_enabled(int func);
    if (func == 0) return 1;
    return sb_vf_enable_i && func <= int'(sb_num_vfs_i);
  endfunction

  // Byte range of a request from its length and byte enables
  function automatic bit request_range(mem_hdr_t h, output addr_t start, output int bytes,
                                       output string why);
    int dws = (h.dw0.length == 0) ? 1024 : int'(h.dw0.length);
    int first_skip;
    int last_keep;
    addr_t base = mem_hdr_addr(hdr_t'(h));
    why = "";
    start = base;
    bytes = 0;
    if (h.first_be == 0) begin
      why = "first byte enable zero";
      return 0;
    end
    if (dws == 1 && h.last_be != 0) begin
      why = "last byte enable set on a one-dword request";
      return 0;
    end
    if (dws > 1 && h.last_be == 0) begin
      why = "last byte enable zero";
      return 0;
    end
    first_skip = 0;
    while (!h.first_be[first_skip]) first_skip++;
    if (dws == 1) begin
      int top = 3;
      while (!h.first_be[top]) top--;
      for (int b = first_skip; b <= top; b++)
        if (!h.first_be[b]) begin
          why = "byte enables not contiguous";
          return 0;
        end
      start = base + addr_t'(first_skip);
      bytes = top - first_skip + 1;
      return 1;
    end
    for (int b = first_skip; b < 4; b++)
      if (!h.first_be[b]) begin
        why = "first byte enables not contiguous";
        return 0;
      end
    last_keep = 0;
    while (last_keep < 4 && h.last_be[last_keep]) last_keep++;
    for (int b = last_keep; b < 4; b++)
      if (h.last_be[b]) begin
        why = "last byte enables not contiguous";
        return 0;
      end
    start = base + addr_t'(first_skip);
    bytes = dws * 4 - first_skip - (4 - last_keep);
    return 1;
  endfunction

  // Checks common to every request header
  function automatic bit header_legal(hdr_t hdr, int func, output addr_t start, output int bytes,
                                      output bit write);
    mem_hdr_t h = mem_hdr_t'(hdr);
    addr_t base = mem_hdr_addr(hdr);
    string why;
    int limit;
    write = 0;
    start = 0;
    bytes = 0;
    if (h.dw0.kind != TypeMem ||
        !(h.dw0.fmt inside {FmtNoData3, FmtNoData4, FmtData3, FmtData4})) begin
      tb_error($sformatf("RQ fmt %b type %b is not a memory request", h.dw0.fmt, h.dw0.kind));
      return 0;
    end
    write = h.dw0.fmt[1];
    if (h.dw0.fmt[0] && base[63:32] == 0) begin
      tb_error($sformatf("RQ 4DW header for address %h below 4 GiB", base));
      return 0;
    end
    if (h.dw0.t9 || h.dw0.t8 || h.dw0.tc != 0 || h.dw0.attr2 || h.dw0.ln || h.dw0.th ||
        h.dw0.td || h.dw0.ep || h.dw0.attr != 0 || h.dw0.at != 0 ||
        (h.dw0.fmt[0] && h.ph != 0)) begin
      tb_error($sformatf("RQ header field that must be zero is set (dw0 %h)", h.dw0));
      return 0;
    end
    if (!h.dw0.fmt[0] && hdr[127:96] != 0) begin
      tb_error("RQ 3DW header with bits [127:96] set");
      return 0;
    end
    if (!request_range(h, start, bytes, why)) begin
      tb_error($sformatf("RQ f%0d addr %h length %0d: %s", func, base, h.dw0.length, why));
      return 0;
    end
    if ((start >> 12) != ((start + addr_t'(bytes) - 1) >> 12)) begin
      tb_error($sformatf("RQ f%0d %s %h+%0d crosses 4 KiB", func, write ? "write" : "read",
                         start, bytes));
      return 0;
    end
    // A header offered before its function lost the right to send may still be taken, because
    // an offered header stays until it is accepted
    if (!func_enabled(func) && cycle > enabled_last[func] + 8 &&
        enabled_last[func] < offered_at) begin
      tb_error($sformatf("RQ from function %0d which is not enabled", func));
      return 0;
    end
    if (!sb_bme_i[func] && cycle > bme_low_since[func] + 8 &&
        bme_low_since[func] < offered_at) begin
      tb_error($sformatf("RQ from function %0d without bus mastering", func));
      return 0;
    end
    limit = write ? mps_bytes(sb_mps_i[func]) : mps_bytes(sb_mrrs_i[func]);
    if (limit > int'(MaxReqBytes)) limit = int'(MaxReqBytes);
    if (int'(h.dw0.length) * 4 > limit) begin
      tb_error($sformatf("RQ f%0d %s of %0d dwords over the %0d-byte limit", func,
                         write ? "write" : "read", h.dw0.length, limit));
      return 0;
    end

    // Check that a data read or any write stops at a multiple of the limit
    if ((write || int'(h.tag) >= int'(FirstDataTag)) &&
        (start / addr_t'(limit)) != ((start + addr_t'(bytes) - 1) / addr_t'(limit))) begin
      tb_error($sformatf("RQ f%0d %s %h+%0d crosses a multiple of %0d bytes", func,
                         write ? "write" : "read", start, bytes, limit));
      return 0;
    end
    return 1;
  endfunction

  // Error entry covering a byte range, if any
  function automatic int error_for(addr_t start, int bytes);
    foreach (host_errors[i])
      if (start < host_errors[i].base + host_errors[i].size &&
          host_errors[i].base < start + addr_t'(bytes))
        return i;
    return -1;
  endfunction

  // Build the completions of one read, split at split_bytes boundaries
  function automatic void plan_read(host_read_t rd);
    addr_t piece_start = rd.start;
    addr_t finish = rd.start + addr_t'(rd.bytes);
    int index = 0;
    int err = error_for(rd.start, rd.bytes);
    host_err_e kind = HE_UR;
    int position = 0;
    cpl_tlp_t list[$];
    if (err >= 0) begin
      kind = host_errors[err].kind;
      position = host_errors[err].position;
      if (kind inside {HE_DROP, HE_RESERVED_DROP})
        timeout_log[rd.func].push_back(rd.accept_cycle);
    end
    while (piece_start < finish) begin
      addr_t boundary = (piece_start / addr_t'(split_bytes) + 1) * addr_t'(split_bytes);
      addr_t piece_end = (boundary < finish) ? boundary : finish;
      cpl_tlp_t tlp;
      cpl_hdr_t ch;
      int remaining = int'(finish - piece_start);
      ch = '0;
      tlp.func = rd.func;
      ch.tag = 8'(rd.tag);
      ch.lower_addr = piece_start[6:0];
      ch.byte_count = 12'(remaining);
      if (err >= 0 && index == position &&
          kind inside {HE_UR, HE_CA, HE_CRS, HE_RESERVED, HE_RESERVED_DROP}) begin
        cpl_tlp_t bare;
        bare.func = rd.func;
        ch.dw0.fmt = FmtNoData3;
        ch.dw0.kind = TypeCpl;
        ch.dw0.length = 0;
        case (kind)
          HE_UR: ch.status = CPL_UR;
          HE_CRS: ch.status = CPL_CRS;
          HE_CA: ch.status = CPL_CA;
          default: ch.status = cpl_status_e'(host_errors[err].status);
        endcase
        bare.hdr = hdr_t'(ch);
        bare.dw_en.push_back('0);
        bare.data.push_back('0);
        bare.bytes = 0;
        list.push_back(bare);
        if (kind != HE_RESERVED) break;
      end
      if (err >= 0 && kind == HE_DROP && index >= position) break;
      begin
        addr_t first_dw = piece_start & ~addr_t'(3);
        int dws = int'((piece_end + 3 - first_dw) / 4);
        int lane = int'(first_dw[5:2]);
        int beat_count = (lane + dws + 15) / 16;
        ch.dw0.fmt = FmtData3;
        ch.dw0.kind = TypeCpl;
        ch.dw0.length = 10'(dws);
        ch.dw0.ep = (err >= 0 && kind == HE_POISON &&
                     (index == position || (piece_end == finish && index < position)));
        ch.status = CPL_SC;
        tlp.hdr = hdr_t'(ch);
        tlp.bytes = int'(piece_end - piece_start);
        for (int b = 0; b < beat_count; b++) begin
          tlp.dw_en.push_back('0);
          tlp.data.push_back('0);
        end
        for (int i = 0; i < dws; i++) begin
          int slot = lane + i;
          for (int k = 0; k < 4; k++) begin
            addr_t byte_addr = first_dw + addr_t'(4 * i) + addr_t'(k);
            byte unsigned value = host_mem.read8(byte_addr);
            if (byte_addr < piece_start || byte_addr >= piece_end) value = 8'(rng.next());
            tlp.data[slot / 16][8 * (4 * (slot % 16) + k) +: 8] = value;
          end
          tlp.dw_en[slot / 16][slot % 16] = 1'b1;
        end
        list.push_back(tlp);
      end
      piece_start = piece_end;
      index++;
    end
    read_cpls[rd.tag] = list;
    if (list.size() == 0) begin
      tag_busy.delete(rd.tag);
      dropped_reads++;
    end
  endfunction

  // Plan a read in full, ignoring injected errors, and hold its completions back
  function automatic void hold_late(host_read_t rd);
    host_err_t saved[$] = host_errors;
    host_errors.delete();
    plan_read(rd);
    host_errors = saved;
    timeout_log[rd.func].push_back(rd.accept_cycle);
    foreach (read_cpls[rd.tag][i]) begin
      late_cpl_t entry;
      entry.tlp = read_cpls[rd.tag][i];
      entry.send_cycle = cycle + late_delay;
      late_cpls.push_back(entry);
    end
    read_cpls.delete(rd.tag);
    tag_busy.delete(rd.tag);
    dropped_reads++;
    late_size = 0;
  endfunction

  // Take one read request
  function automatic void accept_read(hdr_t hdr, int func, addr_t start, int bytes);
    mem_hdr_t h = mem_hdr_t'(hdr);
    host_read_t rd;
    int tag = int'(h.tag);
    reads_seen++;
    if (tag_busy.exists(tag)) begin
      tb_error($sformatf("RQ read tag %0d reused while outstanding", tag));
      return;
    end
    if (check_reads && !host_allowed(func, start, addr_t'(bytes), 0))
      tb_error($sformatf("RQ read by f%0d of %h+%0d outside its memory", func, start, bytes));
    if (tag < int'(NumWalkTag)) begin
      walk_cycle = cycle;
      if (func != 0 || bytes != 64 || start[5:0] != 0)
        tb_error($sformatf("table read tag %0d by f%0d at %h+%0d", tag, func, start, bytes));
      if (watch_size != 0 && start >= watch_base && start < watch_base + watch_size) begin
        watch_tag = tag;
        watch_accept = cycle;
        watch_done = 0;
        watch_size = 0;
        -> watch_seen;
      end
    end else if (tag < int'(FirstDataTag)) begin
      if (start[4:0] != 0 || bytes % 32 != 0 || bytes > 256 ||
          (start >> 8) != ((start + addr_t'(bytes) - 1) >> 8))
        tb_error($sformatf("descriptor fetch tag %0d at %h+%0d", tag, start, bytes));
    end
    rd.tag = tag;
    rd.func = func;
    rd.start = start;
    rd.bytes = bytes;
    rd.ready_cycle = cycle + longint'(latency) + longint'(rng.below(latency_jitter + 1));
    foreach (latency_ranges[i])
      if (start >= latency_ranges[i].base &&
          start < latency_ranges[i].base + latency_ranges[i].size)
        rd.ready_cycle = cycle + longint'(latency_ranges[i].latency);
    rd.accept_cycle = cycle;
    rd.writes_ahead = write_headers;
    tag_busy[tag] = 1;
    held_reads.push_back(rd);
    read_log.push_back('{tag, func, start, bytes, cycle});
  endfunction

  // Sample read data only once the posted writes ahead of the read have landed
  function automatic void release_reads();
    while (held_reads.size() > 0 && held_reads[0].writes_ahead <= writes_landed) begin
      host_read_t rd = held_reads.pop_front();
      reads.push_back(rd);
      if (late_size != 0 && rd.start >= late_base && rd.start < late_base + late_size)
        hold_late(rd);
      else plan_read(rd);
    end
  endfunction

  // Reads of a function with completions not yet started
  function automatic int open_reads(int func);
    int count = 0;
    foreach (held_reads[i]) if (held_reads[i].func == func) count++;
    foreach (reads[i])
      if (reads[i].func == func && read_cpls.exists(reads[i].tag) &&
          read_cpls[reads[i].tag].size() > 0)
        count++;
    return count;
  endfunction

  // Apply one write once all its beats are here
  function automatic void apply_write(host_write_t wr);
    mem_hdr_t h = mem_hdr_t'(wr.hdr);
    addr_t start;
    int bytes;
    string why;
    addr_t first_dw;
    int lane;
    int dws = int'(h.dw0.length);
    byte unsigned payload[];
    if (!request_range(h, start, bytes, why)) tb_error($sformatf("RQ write: %s", why));
    first_dw = start & ~addr_t'(3);
    lane = int'(first_dw[5:2]);
    payload = new[bytes];
    for (int b = 0; b < wr.beats; b++) begin
      host_beat_t beat = beats.pop_front();
      lanes_t expect_lanes = '0;
      for (int i = 0; i < dws; i++)
        if ((lane + i) / 16 == b) expect_lanes[(lane + i) % 16] = 1'b1;
      if (beat.dw_en != expect_lanes)
        tb_error($sformatf("RQ write %h beat %0d dw_en %h, expected %h", start, b, beat.dw_en,
                           expect_lanes));
      if (beat.last != (b == wr.beats - 1))
        tb_error($sformatf("RQ write %h beat %0d last %0b", start, b, beat.last));
      for (int i = 0; i < dws; i++) begin
        int slot = lane + i;
        if (slot / 16 != b) continue;
        for (int k = 0; k < 4; k++) begin
          addr_t byte_addr = first_dw + addr_t'(4 * i) + addr_t'(k);
          int position = int'(byte_addr - start);
          if (byte_addr >= start && byte_addr < start + addr_t'(bytes))
            payload[position] = beat.data[8 * (4 * (slot % 16) + k) +: 8];
        end
      end
    end
    writes_seen++;
    write_log.push_back('{-1, wr.func, start, bytes, cycle});
    if (!host_allowed(wr.func, start, addr_t'(bytes), 1)) begin
      tb_error($sformatf("isolation: write by f%0d to %h+%0d outside its writable memory",
                         wr.func, start, bytes));
      return;
    end
    host_mem.write_bytes(start, payload);
    count_bytes(wr.func, bytes, 1);
    write_total[wr.func] += longint'(bytes);
    note_record(wr.func, start, payload);
    note_message(wr.func, start, payload);
  endfunction

  function automatic void note_record(int func, addr_t start, byte unsigned payload[]);
    foreach (rings[i]) begin
      if (rings[i].func != func || start < rings[i].base ||
          start >= rings[i].base + addr_t'(16 * rings[i].entries))
        continue;
      begin
        record_log_t entry;
        if (payload.size() != 16 || start[3:0] != 0)
          tb_error($sformatf("record write f%0d at %h of %0d bytes", func, start,
                             payload.size()));
        if (payload.size() < 8) return;
        entry.func = func;
        entry.queue = rings[i].queue;
        entry.entry = int'((start - rings[i].base) / 16);
        entry.cookie = {payload[3], payload[2], payload[1], payload[0]};
        entry.index = {16'h0, payload[5], payload[4]};
        entry.status = {24'h0, payload[6]};
        entry.phase = payload[7][0];
        entry.cycle = cycle;
        record_log.push_back(entry);
        tb_note($sformatf("record f%0d q%0d entry %0d cookie %h status %0d phase %0b", func,
                          entry.queue, entry.entry, entry.cookie, entry.status, entry.phase));
        record_arrived(entry);
        model_record(func, start, payload);
      end
      return;
    end
  endfunction

  function automatic void note_message(int func, addr_t start, byte unsigned payload[]);
    foreach (irq_addrs[i]) begin
      if (irq_addrs[i].addr != start) continue;
      begin
        msi_msg_t message;
        if (irq_addrs[i].func != func)
          tb_error($sformatf("MSI-X for f%0d vector %0d sent by f%0d", irq_addrs[i].func,
                             irq_addrs[i].vector, func));
        if (payload.size() != 4) tb_error($sformatf("MSI-X write of %0d bytes", payload.size()));
        message.func = irq_addrs[i].func;
        message.vector = irq_addrs[i].vector;
        message.addr = start;
        message.data = (payload.size() >= 4) ?
            {payload[3], payload[2], payload[1], payload[0]} : 0;
        message.cycle = cycle;
        msi_log.push_back(message);
        tb_note($sformatf("MSI-X f%0d vector %0d data %h", message.func, message.vector,
                          message.data));
        message_arrived(message);
        model_message(func, start, message.data);
      end
      return;
    end
  endfunction

  // Pair queued write headers with payload beats in order
  function automatic void pair_writes();
    while (writes.size() > 0 && beats.size() >= writes[0].beats) begin
      host_write_t wr = writes.pop_front();
      apply_write(wr);
      writes_landed++;
    end
  endfunction

  // Completion sender state
  cpl_tlp_t current;
  int current_beat;
  bit sending;
  bit [14:0] history;

  // Cycle of the latest table read
  longint unsigned walk_cycle;

  // Cycle of each function's latest completion
  longint unsigned completion_cycle[int];

  function automatic longint unsigned last_completion(int func);
    return completion_cycle.exists(func) ? completion_cycle[func] : 0;
  endfunction

  // Pick a ready completion, random across tags, in order within a tag
  function automatic bit pick_completion();
    int ready[$];
    if (late_cpls.size() > 0 && late_cpls[0].send_cycle <= cycle) begin
      late_cpl_t entry = late_cpls.pop_front();
      current = entry.tlp;
      late_sent++;
      return 1;
    end
    foreach (reads[i])
      if (reads[i].ready_cycle <= cycle && read_cpls.exists(reads[i].tag) &&
          read_cpls[reads[i].tag].size() > 0)
        ready.push_back(i);
    if (ready.size() == 0) return 0;
    begin
      int pick = reorder ? ready[rng.below(ready.size())] : ready[0];
      int tag = reads[pick].tag;
      current = read_cpls[tag].pop_front();
      count_bytes(reads[pick].func, current.bytes, 0);
      read_total[reads[pick].func] += longint'(current.bytes);
      if (read_cpls[tag].size() == 0) begin
        read_cpls.delete(tag);
        tag_busy.delete(tag);
        reads.delete(pick);
      end
    end
    return 1;
  endfunction

  // Forget reads whose completions were all dropped
  function automatic void retire_dropped();
    for (int i = reads.size() - 1; i >= 0; i--)
      if (!read_cpls.exists(reads[i].tag) || read_cpls[reads[i].tag].size() == 0) begin
        tag_busy.delete(reads[i].tag);
        read_cpls.delete(reads[i].tag);
        reads.delete(i);
      end
  endfunction

  function automatic void drive_beat();
    rc_valid_o <= 1'b1;
    rc_sop_o <= (current_beat == 0);
    rc_eop_o <= (current_beat == current.data.size() - 1);
    rc_hdr_o <= current.hdr;
    rc_func_o <= func_t'(current.func);
    rc_dw_en_o <= current.dw_en[current_beat];
    rc_data_o <= current.data[current_beat];
  endfunction

  initial begin
    rq_hdr_ready_o = 1'b0;
    rq_data_ready_o = 1'b0;
    rc_valid_o = 1'b0;
    rc_sop_o = 1'b0;
    rc_eop_o = 1'b0;
    rc_hdr_o = '0;
    rc_func_o = '0;
    rc_dw_en_o = '0;
    rc_data_o = '0;
    sending = 0;
    history = '0;
    foreach (bme_low_since[i]) bme_low_since[i] = 0;
    foreach (enabled_last[i]) enabled_last[i] = 0;
    offered_at = 0;
  end

  // Model state changes at the edge and is read again within the same edge
  /* verilator lint_off BLKSEQ */
  // Sideband history
  always @(posedge clk_i) begin
    for (int f = 0; f < int'(NumFunc); f++) begin
      if (sb_bme_i[f]) bme_low_since[f] = cycle;
      if (func_enabled(f)) enabled_last[f] = cycle;
    end
  end

  // Request intake
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_pending();
      rq_hdr_ready_o <= 1'b0;
      rq_data_ready_o <= 1'b0;
    end else begin
      if (rq_hdr_valid_i && rq_hdr_ready_o) begin
        automatic mem_hdr_t seen = mem_hdr_t'(rq_hdr_i);
        addr_t start;
        int bytes;
        bit write;
        if (trace)
          tb_note($sformatf("RQ f%0d %s %h dwords %0d tag %0d offered %0d", rq_hdr_func_i,
                            seen.dw0.fmt[1] ? "MWr" : "MRd", mem_hdr_addr(rq_hdr_i),
                            seen.dw0.length, seen.tag, offered_at));
        request_cycle[int'(rq_hdr_func_i)] = cycle;
        if (!header_legal(rq_hdr_i, int'(rq_hdr_func_i), start, bytes, write)) begin
          bad_tlps++;
        end else if (write) begin
          host_write_t wr;
          wr.hdr = rq_hdr_i;
          wr.func = int'(rq_hdr_func_i);
          wr.beats = (int'(start[5:2]) + int'(seen.dw0.length) + 15) / 16;
          writes.push_back(wr);
          write_headers++;
        end else begin
          accept_read(rq_hdr_i, int'(rq_hdr_func_i), start, bytes);
        end
      end
      if (rq_data_valid_i && rq_data_ready_o) begin
        host_beat_t beat;
        automatic int owed = 0;
        foreach (writes[i]) owed += writes[i].beats;
        if (beats.size() >= owed) tb_error("RQ payload beat before its write header");
        beat.data = rq_data_i;
        beat.dw_en = rq_data_dw_en_i;
        beat.last = rq_data_last_i;
        beats.push_back(beat);
      end
      // Note where the next header's offer can begin
      if (!rq_hdr_valid_i || rq_hdr_ready_o) offered_at = cycle + 1;
      pair_writes();
      release_reads();
      rq_hdr_ready_o <= !rng.chance(hdr_stall_pct);
      rq_data_ready_o <= !rng.chance(data_stall_pct);
    end
  end

  // Completion sender, at most 15 beats in any 16 cycles
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      sending = 0;
      history = '0;
      rc_valid_o <= 1'b0;
    end else begin
      automatic bit taken = rc_valid_o && rc_ready_i;
      history = {history[13:0], taken};
      if (taken) begin
        current_beat++;
        if (current_beat == current.data.size()) begin
          automatic cpl_hdr_t sent = cpl_hdr_t'(current.hdr);
          sending = 0;
          completion_cycle[current.func] = cycle;
          if (current.func == 0 && int'(sent.tag) == watch_tag &&
              int'(sent.byte_count) == current.bytes) begin
            watch_done = cycle;
            watch_tag = -1;
          end
        end
      end
      retire_dropped();
      if (!(rc_valid_o && !rc_ready_i)) begin
        rc_valid_o <= 1'b0;
        if ($countones(history) < 15 && !rng.chance(rc_gap_pct)) begin
          if (!sending && pick_completion()) begin
            sending = 1;
            current_beat = 0;
          end
          if (sending) drive_beat();
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
