// Completion unit types

package bsp_cpl_pkg;

  import bsp_pkg::*;

  // Sizes
  localparam int unsigned LinesPerTag = 8;
  localparam int unsigned LineIndexW = $clog2(LinesPerTag);
  localparam int unsigned LineCntW = LineIndexW + 1;
  localparam int unsigned BankW = $clog2(NumBank);
  localparam int unsigned BankLineW = $clog2(LinesPerBank);
  localparam int unsigned PosW = 10;
  localparam int unsigned TickW = TimeoutW + 1;
  localparam int unsigned ItemW = 4;
  localparam int unsigned NumHazard = 4;
  localparam int unsigned DataIndexW = $clog2(NumDataTag);

  // Drain queue depths
  localparam int unsigned JobDepth = 4;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned RespDepth = 32;
  localparam int unsigned PurgeDepth = 8;
  localparam int unsigned SeqW = $clog2(RespDepth);

  // Place of a job in the response queue
  typedef logic [SeqW-1:0] seq_t;

  // Data tags numbered from zero, for tables that hold only data reads
  typedef logic [DataIndexW-1:0] data_index_t;

  function automatic data_index_t data_index(tag_t tag);
    return DataIndexW'(tag - tag_t'(FirstDataTag));
  endfunction

  function automatic tag_t data_tag(data_index_t index);
    return tag_t'(index) + tag_t'(FirstDataTag);
  endfunction

  // How a request ended
  typedef enum logic [2:0] {
    END_OK = 3'd0,
    END_UR = 3'd1,
    END_CA = 3'd2,
    END_POISON = 3'd3,
    END_TIMEOUT = 3'd4,
    END_DROP = 3'd5
  } end_kind_e;

  // Tag table entry
  typedef struct packed {
    logic busy;
    logic pending;
    logic ready;
    logic quar;
    logic fail;
    logic drop;
  } tag_flags_t;

  typedef struct packed {
    tag_class_e tclass;
    func_t func;
    queue_t qnum;
    logic epoch;
    logic [FetchIdW-1:0] fetch_id;
    logic lo6;
  } tag_fixed_t;

  typedef struct packed {
    logic [PosW-1:0] pos;
    logic [PosW-1:0] remaining;
    logic [LineCntW-1:0] nlines;
  } tag_count_t;

  typedef struct packed {
    tag_flags_t flags;
    tag_fixed_t fixed;
    tag_count_t count;
  } tag_state_t;

  // Finished data read waiting for the drain
  typedef struct packed {
    tag_t tag;
    func_t func;
    end_kind_e kind;
    logic [LineCntW-1:0] nlines;
  } ready_entry_t;

  // Drain-side copy of the issue record
  typedef struct packed {
    queue_t qnum;
    slot_t slot;
    req_len_t len;
    logic [11:0] host_lo;
    dev_off_t dev_off;
  } tag_info_t;

  // Sweep action
  typedef struct packed {
    logic timeout;
    logic release_tag;
    tag_t tag;
    tag_fixed_t fixed;
    logic [LineCntW-1:0] nlines;
  } sweep_event_t;

  // Request end seen by the intake
  typedef struct packed {
    tag_class_e tclass;
    func_t func;
    logic epoch;
  } req_end_t;

  // Drain job end
  typedef struct packed {
    tag_t tag;
    func_t func;
    logic quar;
    logic [LineCntW-1:0] lines;
  } job_end_t;

  // Drain job, one data read
  typedef struct packed {
    seq_t seq;
    tag_t tag;
    func_t func;
    slot_t slot;
    end_kind_e kind;
    logic quar;
    logic discard;
    logic [LineCntW-1:0] nlines;
    logic [LineCntW-1:0] charged;
    logic [ItemW-1:0] items;
    logic [5:0] shift;
    logic lead;
    logic [BeatCountW-1:0] nbeats;
    logic [BeatCountW-1:0] out_beats;
    logic [BeatCountW-1:0] first_burst;
    logic [5:0] dev_lo;
    logic [6:0] last_hi;
  } job_t;

  // Write address of a job, one or two bursts
  typedef struct packed {
    seq_t                  seq;
    func_t                 func;
    logic [DevAddrW-1:6]   line_addr;
    logic [DevAddrW-1:12]  next_page;
    logic [BeatCountW-1:0] first_burst;
    logic [BeatCountW-1:0] second_burst;
  } aw_entry_t;

  // Write responses a job waits for
  typedef struct packed {
    slot_t slot;
    func_t func;
    queue_t qnum;
    status_e status;
    logic [1:0] bursts;
    dev_addr_t addr;
  } resp_entry_t;

  // Data read of a function in teardown, ended without a write
  typedef struct packed {
    tag_t tag;
    func_t func;
    slot_t slot;
    status_e status;
    logic quar;
    logic [LineCntW-1:0] nlines;
    logic [LineCntW-1:0] charged;
  } purge_entry_t;

  // Outcome of a read, or of a read dropped by teardown
  function automatic status_e end_status(end_kind_e kind);
    case (kind)
      END_UR: return ST_CPL_UR;
      END_CA: return ST_CPL_CA;
      END_POISON: return ST_POISON;
      END_TIMEOUT: return ST_TIMEOUT;
      END_DROP: return ST_GATE_DROP;
      default: return ST_OK;
    endcase
  endfunction

  function automatic status_e purge_status(end_kind_e kind);
    return (kind == END_OK) ? ST_GATE_DROP : end_status(kind);
  endfunction

endpackage
