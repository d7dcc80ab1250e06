// Bowsprit endpoint package

package bsp_pkg;

  // Sizes
`ifdef BSP_SMALL
  localparam int unsigned NumFunc = 4;
  localparam int unsigned QueuesPerFunc = 2;
  localparam int unsigned NumTag = 32;
  localparam int unsigned NumWalkTag = 2;
  localparam int unsigned NumFetchTag = 4;
  localparam int unsigned NumLine = 64;
  localparam int unsigned NumSlot = 32;
  localparam int unsigned NumWalker = 2;
  localparam int unsigned Leaf4kSets = 8;
  localparam int unsigned LargeEntries = 8;
  localparam int unsigned UpperEntries = 8;
  localparam int unsigned StageLines = 16;
`else
  localparam int unsigned NumFunc = 64;
  localparam int unsigned QueuesPerFunc = 16;
  localparam int unsigned NumTag = 256;
  localparam int unsigned NumWalkTag = 8;
  localparam int unsigned NumFetchTag = 32;
  localparam int unsigned NumLine = 1024;
  localparam int unsigned NumSlot = 512;
  localparam int unsigned NumWalker = 8;
  localparam int unsigned Leaf4kSets = 128;
  localparam int unsigned LargeEntries = 64;
  localparam int unsigned UpperEntries = 64;
  localparam int unsigned StageLines = 128;
`endif

  localparam int unsigned NumQueue = NumFunc * QueuesPerFunc;
  localparam int unsigned NumDataTag = NumTag - NumWalkTag - NumFetchTag;
  localparam int unsigned Leaf4kWays = 8;
  localparam int unsigned NumBank = 4;
  localparam int unsigned LinesPerBank = NumLine / NumBank;
  localparam int unsigned NumCtx = 2 * NumFunc;

  localparam int unsigned FuncW = $clog2(NumFunc);
  localparam int unsigned QueueW = $clog2(QueuesPerFunc);
  localparam int unsigned QidW = $clog2(NumQueue);
  localparam int unsigned TagW = $clog2(NumTag);
  localparam int unsigned LineW = $clog2(NumLine);
  localparam int unsigned SlotW = $clog2(NumSlot);
  localparam int unsigned WalkerW = $clog2(NumWalker);
  localparam int unsigned FetchIdW = $clog2(NumFetchTag);

  // Tag classes by range
  localparam int unsigned FirstFetchTag = NumWalkTag;
  localparam int unsigned FirstDataTag = NumWalkTag + NumFetchTag;

  // Per-function limits
  localparam int unsigned SlotMinPerFunc = 4;
  localparam int unsigned SlotMaxPerFunc = 64;
  localparam int unsigned FetchMaxPerFunc = 4;
  localparam int unsigned FetchMaxDesc = 8;

  // Datapath
  localparam int unsigned DataW = 512;
  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned NumLane = DataW / 32;
  localparam int unsigned HdrW = 128;
  localparam int unsigned BarW = 3;
  localparam int unsigned HostAddrW = 64;
  localparam int unsigned PhysAddrW = 52;
  localparam int unsigned IovaW = 39;
  localparam int unsigned DevAddrW = 48;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned ReqLenW = 10;
  localparam int unsigned MaxReqBytes = 512;
  localparam int unsigned MaxReqBeats = 9;
  localparam int unsigned BeatCountW = 4;
  localparam int unsigned DescLenW = 32;
  localparam int unsigned RingIndexW = 16;
  localparam int unsigned WeightW = 8;
  localparam int unsigned TagCountW = TagW + 1;
  localparam int unsigned LineCountW = LineW + 1;
  localparam int unsigned TimeoutW = 16;
  localparam int unsigned TimeoutTickCycles = 256;
  localparam int unsigned PageShift = 12;
  localparam int unsigned InvQueueDepth = 8;
  localparam int unsigned FaultLogDepth = 32;
  localparam int unsigned MsixVectors = 16;
  localparam int unsigned MsixVecW = 4;
  localparam int unsigned NpCredits = 8;

  typedef logic [FuncW-1:0] func_t;
  typedef logic [QueueW-1:0] queue_t;
  typedef logic [QidW-1:0] qid_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [WalkerW-1:0] walker_t;
  typedef logic [NumFunc-1:0] func_mask_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [NumLane-1:0] lanes_t;
  typedef logic [DataBytes-1:0] strb_t;
  typedef logic [HdrW-1:0] hdr_t;
  typedef logic [HostAddrW-1:0] host_addr_t;
  typedef logic [PhysAddrW-1:0] phys_addr_t;
  typedef logic [DevAddrW-1:0] dev_addr_t;
  typedef logic [ReqLenW-1:0] req_len_t;

  // Device offset of a descriptor or request. The top bit is set for an offset at or above
  // 2^DevAddrW and stays set as the offset advances, which fails the aperture check.
  typedef logic [DevAddrW:0] dev_off_t;

  // Directions
  typedef enum logic [1:0] {
    DIR_H2D = 2'd0,
    DIR_D2H = 2'd1
  } dir_e;

  // Completion record status
  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_DESC_ERR = 8'h01,
    ST_XLAT_FAULT = 8'h02,
    ST_APERTURE = 8'h03,
    ST_CPL_UR = 8'h04,
    ST_CPL_CA = 8'h05,
    ST_POISON = 8'h06,
    ST_TIMEOUT = 8'h07,
    ST_AXI_ERR = 8'h08,
    ST_GATE_DROP = 8'h09
  } status_e;

  // Fault kinds
  typedef enum logic [3:0] {
    FK_MMIO = 4'd0,
    FK_DOORBELL = 4'd1,
    FK_DESC = 4'd2,
    FK_XLAT = 4'd3,
    FK_APERTURE = 4'd4,
    FK_CPL_UNEXPECTED = 4'd5,
    FK_CPL_UR = 4'd6,
    FK_CPL_CA = 4'd7,
    FK_CPL_POISON = 4'd8,
    FK_CPL_TIMEOUT = 4'd9,
    FK_AXI_RD = 4'd10,
    FK_AXI_WR = 4'd11,
    FK_GATE_DROP = 4'd12,
    FK_QUEUE_HALT = 4'd13,
    FK_MSIX_XLAT = 4'd14
  } fault_kind_e;

  typedef struct packed {
    func_t func;
    queue_t qnum;
    fault_kind_e kind;
    host_addr_t addr;
  } fault_t;

  // TLP formats and types (PCIe Base Specification header DW0)
  localparam logic [2:0] FmtNoData3 = 3'b000;
  localparam logic [2:0] FmtNoData4 = 3'b001;
  localparam logic [2:0] FmtData3 = 3'b010;
  localparam logic [2:0] FmtData4 = 3'b011;
  localparam logic [4:0] TypeMem = 5'b00000;
  localparam logic [4:0] TypeCpl = 5'b01010;

  typedef enum logic [2:0] {
    CPL_SC = 3'b000,
    CPL_UR = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA = 3'b100
  } cpl_status_e;

  // Header DW0, as drawn in the PCIe Base Specification
  typedef struct packed {
    logic [2:0] fmt;
    logic [4:0] kind;
    logic t9;
    logic [2:0] tc;
    logic t8;
    logic attr2;
    logic ln;
    logic th;
    logic td;
    logic ep;
    logic [1:0] attr;
    logic [1:0] at;
    logic [9:0] length;
  } tlp_dw0_t;

  // Memory request header, 4DW layout, DW0 in the low bits
  typedef struct packed {
    logic [29:0] addr_lo;
    logic [1:0] ph;
    logic [31:0] addr_hi;
    logic [15:0] requester;
    logic [7:0] tag;
    logic [3:0] last_be;
    logic [3:0] first_be;
    tlp_dw0_t dw0;
  } mem_hdr_t;

  // Completion header, 3DW layout, DW0 in the low bits
  typedef struct packed {
    logic [31:0] unused;
    logic [15:0] requester;
    logic [7:0] tag;
    logic rsvd;
    logic [6:0] lower_addr;
    logic [15:0] completer;
    cpl_status_e status;
    logic bcm;
    logic [11:0] byte_count;
    tlp_dw0_t dw0;
  } cpl_hdr_t;

  // Descriptor, 32 bytes little-endian in host memory
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] cookie;
    logic [27:0] ctrl_rsvd;
    logic fence;
    logic irq;
    logic [1:0] dir;
    logic [31:0] length;
    logic [63:0] dev_off;
    logic [63:0] host_iova;
  } desc_t;

  // Completion record, 16 bytes little-endian in host memory
  typedef struct packed {
    logic [63:0] reserved;
    logic [6:0] flags_rsvd;
    logic phase;
    logic [7:0] status;
    logic [15:0] index;
    logic [31:0] cookie;
  } record_t;

  // Translation table entry, 8 bytes
  typedef struct packed {
    logic [11:0] rsvd_hi;
    logic [39:0] ppn;
    logic [7:0] rsvd_lo;
    logic leaf;
    logic write;
    logic read;
    logic valid;
  } pte_t;

  typedef enum logic [1:0] {
    LEAF_4K = 2'd0,
    LEAF_2M = 2'd1,
    LEAF_1G = 2'd2,
    LEAF_BYPASS = 2'd3
  } leaf_size_e;

  typedef enum logic [2:0] {
    XF_NONE = 3'd0,
    XF_RANGE = 3'd1,
    XF_INVALID = 3'd2,
    XF_RESERVED = 3'd3,
    XF_MISALIGNED = 3'd4,
    XF_PERMISSION = 3'd5,
    XF_WALK_ERROR = 3'd6
  } xlat_fault_e;

  // Held translation: the leaf covering an address
  typedef struct packed {
    func_t func;
    leaf_size_e size;
    logic read;
    logic write;
    logic epoch;
    logic [HostAddrW-1:PageShift] va_page;
    logic [HostAddrW-1:PageShift] pa_page;
  } xlat_leaf_t;

  // Translation lookups
  localparam int unsigned XlatIdW = 8;
  localparam int unsigned NumXlatClient = 3;
  typedef enum logic [1:0] {
    XC_SCHED = 2'd0,
    XC_QUEUE = 2'd1,
    XC_MSIX = 2'd2
  } xlat_client_e;

  typedef struct packed {
    func_t func;
    queue_t qnum;
    host_addr_t iova;
    logic write;
    logic [XlatIdW-1:0] id;
  } xlat_req_t;

  typedef struct packed {
    logic [XlatIdW-1:0] id;
    logic retry;
    xlat_fault_e fault;
    xlat_leaf_t leaf;
  } xlat_rsp_t;

  // Walk reads, 64 aligned bytes each
  typedef struct packed {
    walker_t walker;
    logic [PhysAddrW-1:6] addr;
  } walk_req_t;

  typedef struct packed {
    walker_t walker;
    logic err;
    data_t data;
  } walk_cpl_t;

  // Tag classes
  typedef enum logic [1:0] {
    TC_WALK = 2'd0,
    TC_FETCH = 2'd1,
    TC_DATA = 2'd2
  } tag_class_e;

  // Read issue record, written to the tag table when a read goes out
  typedef struct packed {
    tag_t tag;
    tag_class_e tclass;
    func_t func;
    queue_t qnum;
    logic [SlotW-1:0] owner;
    logic epoch;
    req_len_t len;
    logic [11:0] host_lo;
    host_addr_t host_addr;
    dev_off_t dev_off;
    logic dropped;
  } rd_issue_t;

  // Resource releases from bsp_cpl back to the quota counters
  typedef struct packed {
    func_t func;
    logic tag;
    logic [3:0] lines;
  } quota_release_t;

  // Descriptor fetch through a reserved tag
  typedef struct packed {
    func_t func;
    queue_t qnum;
    logic [FetchIdW-1:0] fetch_id;
    logic [3:0] count;
    host_addr_t addr;
    logic epoch;
    func_t xfunc;
    logic read_ok;
  } fetch_req_t;

  typedef struct packed {
    logic [FetchIdW-1:0] fetch_id;
    logic last;
    logic err;
    status_e status;
    logic [8:0] offset;
    lanes_t dw_en;
    data_t data;
  } fetch_cpl_t;

  // Descriptor handed to the scheduler
  typedef struct packed {
    func_t func;
    queue_t qnum;
    slot_t slot;
    dir_e dir;
    host_addr_t host_iova;
    dev_off_t dev_off;
    logic [DescLenW-1:0] length;
  } work_t;

  // All requests of a descriptor issued, or its issue ended early
  typedef struct packed {
    slot_t slot;
    logic [15:0] count;
    status_e status;
  } issued_t;

  // One request of a descriptor finished
  typedef struct packed {
    slot_t slot;
    status_e status;
  } req_done_t;

  // D2H write request to bsp_wr
  typedef struct packed {
    func_t func;
    queue_t qnum;
    slot_t slot;
    logic epoch;
    func_t xfunc;
    logic write_ok;
    host_addr_t host_addr;
    dev_off_t dev_off;
    req_len_t len;
  } wr_req_t;

  // RQ sources, in priority order
  typedef enum logic [2:0] {
    RQ_WALK = 3'd0,
    RQ_FETCH = 3'd1,
    RQ_RECORD = 3'd2,
    RQ_MSIX = 3'd3,
    RQ_READ = 3'd4,
    RQ_WRITE = 3'd5
  } rq_src_e;

  // Header handed to the RQ multiplexer with what its gate needs
  typedef struct packed {
    hdr_t hdr;
    func_t func;
    queue_t qnum;
    logic translated;
    func_t xfunc;
    logic perm_ok;
    logic epoch;
    logic [BeatCountW-1:0] beats;
  } rq_hdr_t;

  typedef struct packed {
    data_t data;
    lanes_t dw_en;
    logic last;
  } rq_beat_t;

  // Stream beats at the ports
  typedef struct packed {
    hdr_t hdr;
    func_t func;
    logic [BarW-1:0] bar;
    logic sop;
    logic eop;
    lanes_t dw_en;
    data_t data;
  } cq_beat_t;

  // Register bus
  localparam int unsigned RegAddrW = 16;
  typedef enum logic [2:0] {
    RU_REGS = 3'd0,
    RU_QUEUE = 3'd1,
    RU_XLAT = 3'd2,
    RU_SCHED = 3'd3,
    RU_CPL = 3'd4,
    RU_MSIX = 3'd5,
    RU_FUNC = 3'd6
  } reg_unit_e;
  localparam int unsigned NumRegUnit = 7;

  typedef struct packed {
    func_t func;
    logic mgmt;
    logic [RegAddrW-1:0] addr;
    logic write;
    logic [63:0] wdata;
    logic [7:0] wstrb;
  } reg_req_t;

  typedef struct packed {
    logic err;
    logic [63:0] rdata;
  } reg_rsp_t;

  // MSI-X events
  typedef struct packed {
    func_t func;
    logic [MsixVecW-1:0] vector;
  } msix_event_t;

  // Per-function sideband, registered in bsp_func
  typedef struct packed {
    logic bme;
    logic mse;
    logic [2:0] mps;
    logic [2:0] mrrs;
    logic msix_en;
    logic msix_mask;
  } func_sb_t;

  // Per-function device aperture
  typedef struct packed {
    dev_addr_t base;
    dev_addr_t size;
  } aperture_t;

  // BARs
  localparam logic [BarW-1:0] BarFunc = 3'd0;
  localparam logic [BarW-1:0] BarMgmt = 3'd2;

  // Function BAR map
  localparam logic [15:0] FnQueueBase = 16'h0000;
  localparam int unsigned FnQueueStride = 64;
  localparam logic [5:0] QrDescBase = 6'h00;
  localparam logic [5:0] QrCplBase = 6'h08;
  localparam logic [5:0] QrCtrl = 6'h10;
  localparam logic [5:0] QrStatus = 6'h14;
  localparam logic [5:0] QrHead = 6'h18;
  localparam logic [5:0] QrTail = 6'h1c;
  localparam logic [15:0] FnDoorbellBase = 16'h1000;
  localparam int unsigned FnDoorbellStride = 8;
  localparam logic [15:0] FnMsixTable = 16'h2000;
  localparam logic [15:0] FnMsixPba = 16'h3000;
  localparam logic [15:0] FnFault = 16'h4000;
  localparam logic [15:0] FnInfo = 16'h4008;

  // Queue control fields
  localparam int unsigned QcEnableBit = 0;
  localparam int unsigned QcLog2SizeLsb = 4;
  localparam int unsigned QcVectorLsb = 8;
  localparam int unsigned QcRestartBit = 16;
  localparam int unsigned MinRingLog2 = 3;
  localparam int unsigned MaxRingLog2 = 15;

  // Management BAR map (PF only)
  localparam logic [15:0] MgId = 16'h0000;
  localparam logic [15:0] MgStatus = 16'h0004;
  localparam logic [15:0] MgCplTimeout = 16'h0008;
  localparam logic [15:0] MgInvAddr = 16'h0010;
  localparam logic [15:0] MgInvCmd = 16'h0018;
  localparam logic [15:0] MgInvStatus = 16'h001c;
  localparam logic [15:0] MgFaultLog = 16'h0020;
  localparam logic [15:0] MgFaultOverflow = 16'h0028;
  localparam logic [15:0] MgPfVector = 16'h0030;
  localparam logic [15:0] MgFuncBase = 16'h1000;
  localparam int unsigned MgFuncStride = 64;
  localparam logic [5:0] MfWeight = 6'h00;
  localparam logic [5:0] MfTagQuota = 6'h04;
  localparam logic [5:0] MfLineQuota = 6'h08;
  localparam logic [5:0] MfAperBase = 6'h10;
  localparam logic [5:0] MfAperSize = 6'h18;
  localparam logic [5:0] MfXlatRoot = 6'h20;
  localparam logic [5:0] MfXlatCtrl = 6'h28;
  localparam logic [5:0] MfFault = 6'h30;

  localparam logic [31:0] BlockId = 32'h4253_5001;

  // Invalidation scopes
  typedef enum logic [1:0] {
    INV_RANGE = 2'd0,
    INV_FUNC = 2'd1,
    INV_ALL = 2'd2
  } inv_scope_e;

  // Helpers
  function automatic int unsigned mps_bytes(logic [2:0] code);
    return 128 << code;
  endfunction

  function automatic qid_t qid(func_t func, queue_t qnum);
    return {func, qnum};
  endfunction

  // Memory request header; 3DW below 4 GiB, 4DW above. DW2 of a 3DW header sits in bits [95:64].
  function automatic hdr_t mem_hdr(host_addr_t addr, logic [12:0] bytes, logic write,
                                   logic [7:0] tag);
    mem_hdr_t h;
    logic [13:0] end_off;
    logic [11:0] dws;
    logic [1:0] last_byte;
    logic four_dw;
    h = '0;
    end_off = {12'b0, addr[1:0]} + {1'b0, bytes};
    dws = 12'((end_off + 14'd3) >> 2);
    last_byte = 2'(end_off - 14'd1);
    four_dw = (addr[63:32] != '0);
    h.dw0.fmt = {1'b0, write, four_dw};
    h.dw0.kind = TypeMem;
    h.dw0.length = dws[9:0];
    h.tag = tag;
    if (dws == 12'd1) begin
      h.first_be = (4'hf << addr[1:0]) & (4'hf >> (2'd3 - last_byte));
      h.last_be = 4'h0;
    end else begin
      h.first_be = 4'hf << addr[1:0];
      h.last_be = 4'hf >> (2'd3 - last_byte);
    end
    if (four_dw) begin
      h.addr_hi = addr[63:32];
      h.addr_lo = addr[31:2];
    end else begin
      h.addr_hi = {addr[31:2], 2'b00};
      h.addr_lo = '0;
    end
    return hdr_t'(h);
  endfunction

  // Address of a memory request header, 3DW or 4DW
  function automatic host_addr_t mem_hdr_addr(hdr_t hdr);
    /* verilator lint_off UNUSEDSIGNAL */
    // Tag, byte enables and requester are not part of the address
    mem_hdr_t h;
    /* verilator lint_on UNUSEDSIGNAL */
    h = mem_hdr_t'(hdr);
    if (h.dw0.fmt[0]) return {h.addr_hi, h.addr_lo, 2'b00};
    return {32'b0, h.addr_hi[31:2], 2'b00};
  endfunction

endpackage
