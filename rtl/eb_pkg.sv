package eb_pkg;

  // build selection
`ifdef EB_FORMAL
  localparam int unsigned NumPairs = `ifdef EB_FORMAL_PAIRS `EB_FORMAL_PAIRS `else 1 `endif;
  localparam int unsigned NumSets = 4;
  localparam int unsigned ResvLines = 4;
  localparam int unsigned SkewDepth = 4;
  localparam int unsigned ReplDepth = 8;
  localparam int unsigned CkptWords = 4;
`elsif EB_SMALL
  localparam int unsigned NumPairs = 1;
  localparam int unsigned NumSets = 64;
  localparam int unsigned ResvLines = 128;
  localparam int unsigned SkewDepth = 32;
  localparam int unsigned ReplDepth = 128;
  localparam int unsigned CkptWords = 80;
`else
  localparam int unsigned NumPairs = 4;
  localparam int unsigned NumSets = 256;
  localparam int unsigned ResvLines = 128;
  localparam int unsigned SkewDepth = 32;
  localparam int unsigned ReplDepth = 128;
  localparam int unsigned CkptWords = 80;
`endif

  // sizes
  localparam int unsigned NumCores = 2 * NumPairs;
  localparam int unsigned PairW = (NumPairs > 1) ? $clog2(NumPairs) : 1;
  localparam int unsigned AddrW = 40;
  localparam int unsigned DataW = 128;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned BeatOffW = $clog2(StrbW);
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffW = $clog2(LineBytes);
  localparam int unsigned BeatsPerLine = LineBytes / StrbW;
  localparam int unsigned BeatIdxW = $clog2(BeatsPerLine);
  localparam int unsigned LineW = 8 * LineBytes;
  localparam int unsigned NumWays = 4;
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned NumLines = NumSets * NumWays;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned LineIdxW = $clog2(NumLines);
  localparam int unsigned TagW = AddrW - LineOffW - SetW;
  localparam int unsigned LineAddrW = AddrW - LineOffW;
  localparam int unsigned SharedLines = NumLines - NumPairs * ResvLines;
  localparam int unsigned LineCntW = $clog2(NumLines + 1);
  localparam int unsigned ReplCntW = $clog2(ReplDepth + 1);
  localparam int unsigned SkewCntW = $clog2(SkewDepth + 1);
  localparam int unsigned CkptWordW = 64;
  localparam int unsigned CkptIdxW = $clog2(CkptWords);

  // ecc words
  localparam int unsigned EccDataW = 64;
  localparam int unsigned EccCodeW = 72;
  localparam int unsigned EccSynW = 8;

  // epochs and counts
  localparam int unsigned EpochW = 4;
  localparam int unsigned CountW = 64;
  localparam int unsigned CloseMargin = 16;
  localparam int unsigned MaxRetries = 3;
  localparam int unsigned HaltAckLimit = 64;
  localparam int unsigned RestartLimit = 100;
  localparam int unsigned DefaultStallTimeout = 4096;
  // discards of a pair, wrapping, carried by every register on the pair's path
  localparam int unsigned DiscCntW = 2;

  // axi
  localparam int unsigned CoreIdW = 4;
  localparam int unsigned MgrTrkW = 5;
  localparam int unsigned MgrIdW = PairW + MgrTrkW;
  localparam int unsigned MgrReads = 32;
  localparam int unsigned MgrWrites = 32;
  localparam int unsigned DefaultRdCredits = 8;
  localparam int unsigned CreditW = $clog2(MgrReads + 1);
  localparam int unsigned AtopW = 6;
  localparam int unsigned MaxCoreBeats = 4;
  localparam int unsigned SeqW = 8;

  // registers, firewall, interrupts
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned NumRegions = 16;
  localparam int unsigned RegionIdxW = $clog2(NumRegions);
  localparam int unsigned NumDomains = 16;
  localparam int unsigned DomainW = $clog2(NumDomains);
  localparam int unsigned RegionGranW = 12;
  localparam int unsigned NumIrqs = 64;
  localparam int unsigned IrqIdW = $clog2(NumIrqs);
  localparam int unsigned WeightW = 8;
  localparam int unsigned BudgetW = 24;
  localparam int unsigned HeadroomW = 8;
  localparam int unsigned TimeoutW = 16;
  localparam int unsigned StatCntW = 32;
  localparam int unsigned DrainIncW = $clog2(StrbW + 1);

  // fatal escalation deadlines
  localparam int unsigned FatalNmiCycles = 24;
  localparam int unsigned FatalFaultCycles = 48;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [StrbW-1:0] strb_t;
  typedef logic [LineW-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [PairW-1:0] pair_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [LineIdxW-1:0] line_idx_t;
  typedef logic [LineCntW-1:0] line_cnt_t;
  typedef logic [BeatIdxW-1:0] beat_idx_t;
  typedef logic [CoreIdW-1:0] core_id_t;
  typedef logic [MgrIdW-1:0] mgr_id_t;
  typedef logic [MgrTrkW-1:0] trk_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [DomainW-1:0] domain_t;
  typedef logic [CkptWordW-1:0] ckpt_word_t;
  typedef logic [IrqIdW-1:0] irq_id_t;
  typedef logic [DiscCntW-1:0] disc_cnt_t;

  // axi encodings
  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr  = 2'b01,
    BurstWrap  = 2'b10,
    BurstRsvd  = 2'b11
  } axi_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  // core port
  typedef struct packed {
    core_id_t       id;
    addr_t          addr;
    logic [7:0]     len;
    logic [2:0]     size;
    axi_burst_e     burst;
    logic           lock;
    logic [3:0]     cache;
    logic [2:0]     prot;
    logic [AtopW-1:0] user;
  } core_aw_t;

  typedef struct packed {
    core_id_t   id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
  } core_ar_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } axi_w_t;

  typedef struct packed {
    core_id_t  id;
    axi_resp_e resp;
  } core_b_t;

  typedef struct packed {
    core_id_t  id;
    data_t     data;
    axi_resp_e resp;
    logic      last;
  } core_r_t;

  typedef struct packed {
    core_aw_t aw;
    logic     aw_valid;
    axi_w_t   w;
    logic     w_valid;
    logic     b_ready;
    core_ar_t ar;
    logic     ar_valid;
    logic     r_ready;
  } core_req_t;

  typedef struct packed {
    logic    aw_ready;
    logic    w_ready;
    core_b_t b;
    logic    b_valid;
    logic    ar_ready;
    core_r_t r;
    logic    r_valid;
  } core_rsp_t;

  // manager port
  typedef struct packed {
    mgr_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
  } mgr_ax_t;

  typedef struct packed {
    mgr_id_t   id;
    axi_resp_e resp;
  } mgr_b_t;

  typedef struct packed {
    mgr_id_t   id;
    data_t     data;
    axi_resp_e resp;
    logic      last;
  } mgr_r_t;

  typedef struct packed {
    mgr_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    mgr_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } mgr_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    mgr_b_t b;
    logic   b_valid;
    logic   ar_ready;
    mgr_r_t r;
    logic   r_valid;
  } mgr_rsp_t;

  // control port, core to block
  typedef struct packed {
    count_t     retired;
    logic       marker;
    logic       ckpt_valid;
    ckpt_word_t ckpt_data;
    logic       halt_ack;
  } ctrl_in_t;

  // control port, block to core
  typedef struct packed {
    count_t     limit;
    logic       close_req;
    logic       ckpt_ready;
    logic       restore_valid;
    ckpt_word_t restore_data;
    logic       halt;
    logic       restart;
    logic       irq_valid;
    irq_id_t    irq_id;
    count_t     irq_count;
  } ctrl_out_t;

  // apb4
  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [3:0]          pstrb;
    logic [2:0]          pprot;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataW-1:0] prdata;
    logic                pready;
    logic                pslverr;
  } apb_rsp_t;

  // firewall and region table
  typedef struct packed {
    logic [AddrW-1:RegionGranW] base;
    logic [AddrW-1:RegionGranW] limit;
    logic [NumDomains-1:0]      allow;
    logic                       en;
    logic                       device;
    logic                       shared;
  } fw_region_t;

  typedef fw_region_t [NumRegions-1:0] fw_table_t;

  // request classes
  typedef enum logic [1:0] {
    ClsCache      = 2'd0,
    ClsDevice     = 2'd1,
    ClsAtomPriv   = 2'd2,
    ClsAtomShared = 2'd3
  } req_class_e;

  // compared attributes of a request
  typedef struct packed {
    req_class_e       cls;
    logic [AtopW-1:0] atop;
    logic             lock;
    logic [3:0]       cache;
    logic [2:0]       prot;
    logic [2:0]       size;
    axi_burst_e       burst;
    logic [7:0]       len;
  } req_attr_t;

  // one write beat into the skew fifo or from the checker
  typedef struct packed {
    addr_t     addr;
    data_t     data;
    strb_t     strb;
    req_attr_t attr;
    epoch_t    epoch;
    logic      last;
  } cmp_wr_t;

  // one read request record
  typedef struct packed {
    core_id_t  id;
    addr_t     addr;
    req_attr_t attr;
    epoch_t    epoch;
  } cmp_rd_t;

  // responses replicated to the checker, seq is the request's ordinal; the r beat of an atomic
  // carries the ordinal of its write
  typedef struct packed {
    core_r_t r;
    seq_t    seq;
    logic    by_write;
  } repl_r_t;

  typedef struct packed {
    core_b_t b;
    seq_t    seq;
  } repl_b_t;

  // where the response to a captured request comes from
  typedef enum logic [1:0] {
    DestFwd   = 2'd0,
    DestIo    = 2'd1,
    DestCmp   = 2'd2,
    DestLocal = 2'd3
  } rsp_dest_e;

  // main-core write beat into the store buffer
  typedef struct packed {
    addr_t  addr;
    data_t  data;
    strb_t  strb;
    epoch_t epoch;
  } sb_wr_t;

  // a pair's next write that needs a store buffer line, at the address of its first beat
  typedef struct packed {
    addr_t  addr;
    epoch_t epoch;
  } sb_head_t;

  // why an allocation was refused
  typedef enum logic [1:0] {
    RefuseNone     = 2'd0,
    RefuseSetRule  = 2'd1,
    RefuseSetFull  = 2'd2,
    RefuseQuota    = 2'd3
  } refuse_e;

  // main-core read towards fwd, gen flips at every halt
  typedef struct packed {
    core_id_t   id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    epoch_t     epoch;
    logic       gen;
  } rd_req_t;

  typedef struct packed {
    core_id_t  id;
    data_t     data;
    axi_resp_e resp;
    logic      last;
    logic      gen;
  } rd_rsp_t;

  // device accesses and atomics towards eb_io, one record per beat
  typedef enum logic [2:0] {
    IoDevRead   = 3'd0,
    IoDevWrite  = 3'd1,
    IoAtomPriv  = 3'd2,
    IoAtomShared = 3'd3,
    IoExclRead  = 3'd4,
    IoExclWrite = 3'd5
  } io_kind_e;

  typedef struct packed {
    io_kind_e         kind;
    core_id_t         id;
    addr_t            addr;
    logic [7:0]       len;
    logic [2:0]       size;
    axi_burst_e       burst;
    logic [AtopW-1:0] atop;
    data_t            data;
    strb_t            strb;
    logic             last;
    epoch_t           epoch;
    logic             gen;
    logic             shared;
  } io_req_t;

  typedef struct packed {
    logic      is_b;
    core_id_t  id;
    data_t     data;
    axi_resp_e resp;
    logic      last;
    logic      gen;
  } io_rsp_t;

  // store buffer lookup for fwd and its overlay
  typedef struct packed {
    pair_t      pair;
    line_addr_t line;
    trk_t       tag;
  } fwd_lookup_t;

  typedef struct packed {
    trk_t       tag;
    line_data_t data;
    line_mask_t mask;
  } fwd_overlay_t;

  // manager reads for fwd and eb_io
  typedef struct packed {
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    trk_t       tag;
  } mrd_req_t;

  typedef struct packed {
    trk_t      tag;
    data_t     data;
    axi_resp_e resp;
    logic      last;
  } mrd_rsp_t;

  // released device writes from eb_io
  typedef struct packed {
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    data_t      data;
    strb_t      strb;
    logic       last;
    trk_t       tag;
  } mwr_req_t;

  typedef struct packed {
    trk_t      tag;
    axi_resp_e resp;
  } mwr_rsp_t;

  // drain head of one pair and the line read for it
  typedef struct packed {
    line_idx_t  line;
    line_addr_t addr;
    beat_idx_t  first;
    beat_idx_t  last;
  } drain_cand_t;

  typedef struct packed {
    line_idx_t  line;
    pair_t      pair;
    line_addr_t addr;
    beat_idx_t  first;
    beat_idx_t  last;
    line_data_t data;
    line_mask_t mask;
    // uncorrectable ecc words, the data words first and the byte mask last
    logic [LineW/EccDataW:0] uncorr;
  } drain_line_t;

  // quota events
  typedef struct packed {
    logic   valid;
    pair_t  pair;
    epoch_t epoch;
  } alloc_evt_t;

  typedef struct packed {
    logic  valid;
    pair_t pair;
  } free_evt_t;

  // compare results towards eb_epoch
  typedef struct packed {
    logic   pend_valid;
    epoch_t pend_epoch;
    logic   sig_valid;
    epoch_t sig_epoch;
    logic   sig_equal;
  } cmp_status_t;

  // error events towards eb_ras
  typedef enum logic [4:0] {
    ErrNone         = 5'd0,
    ErrMmAddr       = 5'd1,
    ErrMmData       = 5'd2,
    ErrMmStrb       = 5'd3,
    ErrMmAttr       = 5'd4,
    ErrMmEpoch      = 5'd5,
    ErrMmRead       = 5'd6,
    ErrMmMarker     = 5'd7,
    ErrMmSig        = 5'd8,
    ErrTimeout      = 5'd9,
    ErrFifoEcc      = 5'd10,
    ErrFirewall     = 5'd11,
    ErrDecode       = 5'd12,
    ErrSbufEcc      = 5'd13,
    ErrCkptEcc      = 5'd14,
    ErrIoLogEcc     = 5'd15,
    ErrMgrResp      = 5'd16,
    ErrFence        = 5'd17,
    ErrHaltTimeout  = 5'd18,
    ErrBurst        = 5'd19,
    ErrForced       = 5'd20
  } err_kind_e;

  // a report carries the most severe error of its unit and cycle; further errors of the same
  // cycle only set multi and, when corrected, add to corr_extra
  localparam int unsigned ErrCntW = 3;

  typedef struct packed {
    logic               valid;
    err_kind_e          kind;
    pair_t              pair;
    addr_t              addr;
    logic [EccSynW-1:0] syndrome;
    logic               corrected;
    logic               multi;
    logic [ErrCntW-1:0] corr_extra;
  } err_evt_t;

  // severity of a ras record
  typedef enum logic [1:0] {
    SevCorrected   = 2'd0,
    SevUncorrected = 2'd1,
    SevFatal       = 2'd2
  } err_sev_e;

  // one error as a ras record takes it
  typedef struct packed {
    err_kind_e          kind;
    err_sev_e           sev;
    addr_t              addr;
    logic [EccSynW-1:0] syndrome;
  } ras_evt_t;

  // ras sources, seven per pair and two for the block
  localparam int unsigned RasSrcPerPair = 7;
  localparam int unsigned RasSrcMismatch = 0;
  localparam int unsigned RasSrcTimeout = 1;
  localparam int unsigned RasSrcFence = 2;
  localparam int unsigned RasSrcFirewall = 3;
  localparam int unsigned RasSrcCkpt = 4;
  localparam int unsigned RasSrcIoLog = 5;
  localparam int unsigned RasSrcMgr = 6;
  localparam int unsigned RasSrcSbuf = 28;
  localparam int unsigned RasSrcFifo = 29;
  localparam int unsigned RasNumSrc = 30;
  localparam int unsigned RasSrcW = 5;
  localparam int unsigned RasStampW = 64;

  // registers of a ras record
  typedef enum logic [2:0] {
    RecStatus   = 3'd0,
    RecAddrLo   = 3'd1,
    RecAddrHi   = 3'd2,
    RecSyndrome = 3'd3,
    RecTimeLo   = 3'd4,
    RecTimeHi   = 3'd5,
    RecCount    = 3'd6,
    RecBucket   = 3'd7
  } ras_reg_e;

  // error injection targets
  typedef enum logic [3:0] {
    InjNone     = 4'd0,
    InjSbuf     = 4'd1,
    InjCkpt     = 4'd2,
    InjSkew     = 4'd3,
    InjRepl     = 4'd4,
    InjIoLog    = 4'd5,
    InjMismatch = 4'd6,
    InjIrqLog   = 4'd7,
    InjTagWr    = 4'd8,
    InjTagFwd   = 4'd9
  } inj_target_e;

  typedef struct packed {
    logic        arm;
    inj_target_e target;
    pair_t       pair;
    logic        core;
    logic        double_bit;
    logic [6:0]  bit_pos;
  } inj_cfg_t;

  // interrupt routing entry
  typedef struct packed {
    logic  en;
    pair_t pair;
  } irq_route_t;

  // register window of eb_ras behind eb_csr
  localparam int unsigned RegWinW = 10;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [RegWinW-1:0]  addr;
    logic [ApbDataW-1:0] wdata;
    logic [ApbDataW/8-1:0] strb;
  } regwin_req_t;

  typedef struct packed {
    logic [ApbDataW-1:0] rdata;
    logic                err;
  } regwin_rsp_t;

  // epoch state of a pair for the i/o and interrupt units
  typedef struct packed {
    logic   running;
    logic   commit;
    epoch_t commit_epoch;
    count_t commit_count;
    count_t boundary;
    logic   closed;
    logic   front;
    logic   restart;
  } epoch_view_t;

  // per-pair configuration from eb_csr
  typedef struct packed {
    logic                 enable;
    logic [BudgetW-1:0]   budget;
    domain_t              domain;
    logic [WeightW-1:0]   weight;
    logic [CreditW-1:0]   rd_credits;
    line_cnt_t            line_limit;
    line_cnt_t            borrow_limit;
    logic                 borrow_en;
    logic [HeadroomW-1:0] headroom;
    logic [TimeoutW-1:0]  stall_timeout;
  } pair_cfg_t;

  // per-pair events and state towards eb_csr
  typedef struct packed {
    logic          enabled;
    logic          fenced;
    logic          halted;
    logic          restoring;
    epoch_t        epoch;
    logic [1:0]    retries;
    line_cnt_t     lines;
    logic          commit;
    logic          rollback;
    logic [DrainIncW-1:0] drained;
  } pair_stat_t;

  // i/o unit: device accesses, atomics and the i/o log
  localparam int unsigned IoLogEntries = 2;
  localparam int unsigned IoLogIdxW = $clog2(IoLogEntries);
  localparam int unsigned IoHoldBeats = 16;
  localparam int unsigned IoHoldIdxW = $clog2(IoHoldBeats);
  localparam int unsigned IoHoldCntW = $clog2(IoHoldBeats + 1);
  localparam int unsigned IoRspDepth = 4;

  // awatop fields: operation class in bits 5:4, endianness in bit 3, operation in bits 2:0
  typedef enum logic [1:0] {
    AtopNone  = 2'b00,
    AtopStore = 2'b01,
    AtopLoad  = 2'b10,
    AtopOther = 2'b11
  } atop_class_e;

  typedef enum logic [2:0] {
    AmoAdd  = 3'd0,
    AmoClr  = 3'd1,
    AmoEor  = 3'd2,
    AmoSet  = 3'd3,
    AmoSmax = 3'd4,
    AmoSmin = 3'd5,
    AmoUmax = 3'd6,
    AmoUmin = 3'd7
  } amo_op_e;

  localparam logic [AtopW-1:0] AtopSwap = 6'b110000;
  localparam logic [AtopW-1:0] AtopCompare = 6'b110001;

  // released device write beat in the hold queue
  typedef struct packed {
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    data_t      data;
    strb_t      strb;
    logic       last;
    epoch_t     epoch;
  } io_hold_t;

  // shared atomic towards the store buffer: allocate, lock, write committed, unlock
  typedef enum logic [1:0] {
    AtomAlloc  = 2'd0,
    AtomWrite  = 2'd1,
    AtomUnlock = 2'd2
  } atom_op_e;

  typedef struct packed {
    atom_op_e   op;
    pair_t      pair;
    line_addr_t line;
    data_t      data;
    strb_t      strb;
    beat_idx_t  beat;
  } atom_req_t;

  typedef struct packed {
    logic    ok;
    refuse_e reason;
  } atom_rsp_t;

endpackage
