// Mealworm-FTL shared definitions

package mw_pkg;

  // Array limits
  localparam int unsigned MaxChannels = 8;
  localparam int unsigned MaxDiesPerCh = 4;
  localparam int unsigned MaxDies = MaxChannels * MaxDiesPerCh;
  localparam int unsigned MaxPlanes = 2;
  localparam int unsigned UnitsPerPlanePage = 4;
  localparam int unsigned UnitsPerProgram = MaxPlanes * UnitsPerPlanePage;
  localparam int unsigned MaxMembers = MaxDies * MaxPlanes;
  localparam int unsigned MaxSuperblocks = 2048;
  localparam int unsigned MaxPages = 2048;

  localparam int unsigned ChWidth = 3;
  localparam int unsigned DieWidth = 2;
  localparam int unsigned DieIdWidth = ChWidth + DieWidth;
  localparam int unsigned PlaneWidth = 1;
  localparam int unsigned UnitWidth = 2;
  localparam int unsigned BlockWidth = 11;
  localparam int unsigned PageWidth = 11;
  localparam int unsigned MemberWidth = 6;
  localparam int unsigned SbWidth = BlockWidth;
  localparam int unsigned PpaWidth = 30;
  localparam int unsigned MapIdxWidth = 30;
  localparam int unsigned LbaWidth = 30;
  localparam int unsigned UnitCountWidth = 17;
  localparam int unsigned ProgUnitIdxWidth = 3;
  localparam int unsigned ProgUnitCountWidth = 4;

  // Counts and sequences
  localparam int unsigned ValidCountWidth = 20;
  localparam int unsigned EraseCountWidth = 16;
  localparam int unsigned WriteSeqWidth = 48;
  localparam int unsigned JrnlSeqWidth = 32;
  localparam int unsigned RetryWidth = 3;

  // Host interface
  localparam int unsigned NumTags = 64;
  localparam int unsigned TagWidth = 6;
  localparam int unsigned RingEntries = 64;
  localparam int unsigned RingIdxWidth = 6;
  localparam int unsigned SqEntryBytes = 32;
  localparam int unsigned CqEntryBytes = 16;
  localparam int unsigned UnitBytes = 4096;

  // Buses
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiClientIdWidth = 2;
  localparam int unsigned NumAxiClients = 4;
  localparam int unsigned ParDataWidth = 256;
  localparam int unsigned ParStrbWidth = ParDataWidth / 8;
  localparam int unsigned ParIdWidth = 4;
  localparam int unsigned AxilAddrWidth = 12;
  localparam int unsigned AxilDataWidth = 32;

  // Die port
  localparam int unsigned DieTagWidth = 4;

  // Internal widths
  localparam int unsigned NumStreams = 7;
  localparam int unsigned StreamWidth = 3;
  localparam int unsigned NumAccumulators = 8;
  localparam int unsigned AccWidth = 3;
  localparam int unsigned NumProgSlots = 64;
  localparam int unsigned ProgSlotWidth = 6;
  localparam int unsigned MapcIdWidth = 8;
  localparam int unsigned OpTagWidth = 8;
  localparam int unsigned NumBuckets = 32;
  localparam int unsigned BucketWidth = 5;
  localparam int unsigned ScanWidth = 4;

  // Request ports that several units share
  localparam int unsigned NumSetSources = 3;
  localparam int unsigned SetSrcAlloc = 0;
  localparam int unsigned SetSrcJrnl = 1;
  localparam int unsigned SetSrcGc = 2;

  localparam int unsigned NumMaskPorts = 5;
  localparam int unsigned MaskPortAlloc = 0;
  localparam int unsigned MaskPortJrnl = 1;
  localparam int unsigned MaskPortCsr = 2;
  localparam int unsigned MaskPortGc = 3;
  localparam int unsigned MaskPortPar = 4;

  localparam int unsigned NumJrnlSources = 3;
  localparam int unsigned JrnlSrcUpd = 0;
  localparam int unsigned JrnlSrcAlloc = 1;
  localparam int unsigned JrnlSrcGc = 2;
  // Journal records the update pipeline may hold reserved at once
  localparam int unsigned JrnlCreditMax = 32;

  // Scratch region layout, byte offsets from SCRATCH_BASE
  localparam logic [AddrWidth-1:0] ScratchParityOffset = 40'h00_0000_0000;  // 64 x 16 KiB
  localparam logic [AddrWidth-1:0] ScratchJournalOffset = 40'h00_0010_0000;  // 4 x 4 KiB ring
  localparam logic [AddrWidth-1:0] ScratchCkptOffset = 40'h00_0011_0000;  // 4 x 4 KiB copies
  localparam logic [AddrWidth-1:0] ScratchGcOffset = 40'h00_0020_0000;  // 64 x 16 KiB
  localparam logic [AddrWidth-1:0] ScratchRebuildOffset = 40'h00_0030_0000;  // 8 x 4 KiB
  localparam logic [AddrWidth-1:0] ScratchDirectoryOffset = 40'h00_0040_0000;
  localparam logic [AddrWidth-1:0] ScratchBytes = 40'h00_0080_0000;

  // ---------------------------------------------------------------------------
  // Physical address and map entry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [BlockWidth-1:0] block;
    logic [PageWidth-1:0]  page;
    logic [ChWidth-1:0]    ch;
    logic [DieWidth-1:0]   die;
    logic [PlaneWidth-1:0] plane;
    logic [UnitWidth-1:0]  unit;
  } ppa_t;

  // Lost marks a unit whose data could not be rebuilt. Zero means unmapped.
  typedef struct packed {
    logic valid;
    logic lost;
    ppa_t ppa;
  } map_entry_t;

  typedef enum logic {
    CellTlc  = 1'b0,
    CellPslc = 1'b1
  } cell_mode_e;

  // ---------------------------------------------------------------------------
  // Out-of-band field and journal record (16 bytes each)
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OobBlank      = 4'd0,
    OobHost       = 4'd1,
    OobGc         = 4'd2,
    OobParity     = 4'd3,
    OobPad        = 4'd4,
    OobJournal    = 4'd5,
    OobCkptMap    = 4'd6,
    OobCkptBitmap = 4'd7,
    OobCkptSbt    = 4'd8,
    OobCkptPart   = 4'd9,
    OobCkptBbt    = 4'd10
  } oob_kind_e;

  // Checkpoint items in round order
  typedef enum logic [2:0] {
    CkptMap,
    CkptBitmap,
    CkptSbt,
    CkptPart,
    CkptBbt
  } ckpt_item_e;

  // Data units: index is unused, word is the map index.
  // Metadata units: index is the item index, word is the item's journal sequence J.
  typedef struct packed {
    oob_kind_e                kind;
    logic [7:0]               epoch;
    logic [19:0]              index;
    logic [WriteSeqWidth-1:0] seq;
    logic [15:0]              aux;
    logic [31:0]              word;
  } oob_t;

  typedef enum logic [3:0] {
    JrPad     = 4'd0,
    JrHost    = 4'd1,
    JrReloc   = 4'd2,
    JrTrim    = 4'd3,
    JrLost    = 4'd4,
    JrSbOpen  = 4'd5,
    JrSbClose = 4'd6,
    JrSbErase = 4'd7,
    JrSbBad   = 4'd8,
    JrEpoch   = 4'd9
  } jr_type_e;

  typedef struct packed {
    logic valid;
    ppa_t ppa;
  } jr_loc_t;

  // Superblock events reuse map_idx for the superblock and event data.
  typedef struct packed {
    jr_type_e                typ;
    logic [JrnlSeqWidth-1:0] seq;
    logic [MapIdxWidth-1:0]  map_idx;
    jr_loc_t                 old_loc;
    jr_loc_t                 new_loc;
  } jrec_t;

  // ---------------------------------------------------------------------------
  // Host descriptors and completions
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    OpcWrite = 8'h01,
    OpcRead  = 8'h02,
    OpcTrim  = 8'h03,
    OpcFlush = 8'h04
  } opcode_e;

  typedef enum logic [7:0] {
    StSuccess      = 8'h00,
    StInvalidOp    = 8'h01,
    StInvalidField = 8'h02,
    StLbaRange     = 8'h03,
    StSeqError     = 8'h04,
    StNoSpace      = 8'h05,
    StMediaError   = 8'h06,
    StPartDisabled = 8'h07
  } status_e;

  typedef enum logic [1:0] {
    HintDefault = 2'd0,
    HintHot     = 2'd1,
    HintCold    = 2'd2
  } stream_hint_e;

  // Little-endian image: dword 0 is bits [31:0].
  typedef struct packed {
    logic [63:0] reserved_3;  // dwords 6..7
    logic [63:0] buf_addr;  // dwords 4..5
    logic [31:0] reserved_2;  // dword 3
    logic [31:0] units;  // dword 2
    logic [31:0] lba;  // dword 1
    logic [15:0] cid;  // dword 0 [31:16]
    logic [1:0]  reserved_1;  // dword 0 [15:14]
    logic [1:0]  hint;  // dword 0 [13:12]
    logic [2:0]  reserved_0;  // dword 0 [11:9]
    logic        part;  // dword 0 [8]
    logic [7:0]  opcode;  // dword 0 [7:0]
  } sq_entry_t;

  typedef struct packed {
    logic [30:0] reserved_3;  // dword 3 [31:1]
    logic        phase;  // dword 3 [0]
    logic [31:0] reserved_2;  // dword 2
    logic [25:0] reserved_1;  // dword 1 [31:6]
    logic [5:0]  sq_head;  // dword 1 [5:0]
    logic [7:0]  reserved_0;  // dword 0 [31:24]
    logic [7:0]  status;  // dword 0 [23:16]
    logic [15:0] cid;  // dword 0 [15:0]
  } cq_entry_t;

  // Command context kept per tag in mw_cmd, built at decode
  typedef struct packed {
    logic [15:0]               cid;
    status_e                   status;
    logic                      part;
    logic [1:0]                hint;
    logic [LbaWidth-1:0]       lba;
    logic [UnitCountWidth-1:0] units;
    logic [UnitCountWidth-1:0] lookups;
    logic [AddrWidth-13:0]     buf_unit;
  } cmd_ctx_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register block
  // ---------------------------------------------------------------------------

  typedef enum logic {
    ModeRandom    = 1'b0,
    ModeSeqAppend = 1'b1
  } part_mode_e;

  typedef enum logic {
    GcGreedy       = 1'b0,
    GcCostBenefit  = 1'b1
  } gc_policy_e;

  typedef struct packed {
    logic                   enable;
    part_mode_e             mode;
    gc_policy_e             policy;
    logic [6:0]             op_pct;
    logic [SbWidth-1:0]     sb_first;
    logic [SbWidth-1:0]     sb_last;
    logic [MapIdxWidth-1:0] map_base;
    logic [LbaWidth:0]      capacity;  // units, computed at enable
  } part_cfg_t;

  typedef struct packed {
    logic                     enable;
    // geometry, counts (1-based)
    logic [3:0]               channels;
    logic [2:0]               dies_per_ch;
    logic [1:0]               planes;
    logic [BlockWidth:0]      blocks;
    logic [PageWidth:0]       pages_tlc;
    logic [PageWidth:0]       pages_pslc;
    cell_mode_e               cell_mode;
    logic [PageWidth:0]       pages;  // pages per block in the selected cell mode
    // rings and regions
    logic [AddrWidth-1:0]     sq_base;
    logic [AddrWidth-1:0]     cq_base;
    logic [AddrWidth-1:0]     map_base;
    logic [AddrWidth-1:0]     bitmap_base;
    logic [AddrWidth-1:0]     scratch_base;
    // partitions and metadata
    part_cfg_t [1:0]          part;
    logic [SbWidth-1:0]       meta_sb_first;
    logic [SbWidth-1:0]       meta_sb_last;
    // policy
    logic [SbWidth-1:0]       gc_start;
    logic [SbWidth-1:0]       gc_reserve;
    logic [4:0]               bucket_shift;
    logic [15:0]              pace_limit;
    logic [15:0]              pad_timeout;
    logic [RetryWidth-1:0]    retry_max;
    logic [3:0]               ckpt_rate;
    logic [EraseCountWidth-1:0] wl_threshold;
    logic [MemberWidth:0]     min_members;
  } cfg_t;

  // Free superblocks below which host streams open none. Two are kept whenever GC
  // starts at two, because the GC stream opens one only while two are free.
  function automatic logic [SbWidth:0] host_open_floor(cfg_t cfg);
    if ((cfg.gc_start >= SbWidth'(2)) && (cfg.gc_reserve < SbWidth'(2))) begin
      return (SbWidth + 1)'(2);
    end
    return {1'b0, cfg.gc_reserve};
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4 and AXI4-Lite bundles (request: manager outputs, response: subordinate outputs)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  typedef struct packed {
    logic [ParIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } par_ax_t;

  typedef struct packed {
    logic [ParDataWidth-1:0] data;
    logic [ParStrbWidth-1:0] strb;
    logic                    last;
  } par_w_t;

  typedef struct packed {
    logic [ParIdWidth-1:0] id;
    logic [1:0]            resp;
  } par_b_t;

  typedef struct packed {
    logic [ParIdWidth-1:0]   id;
    logic [ParDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } par_r_t;

  typedef struct packed {
    par_ax_t aw;
    logic    aw_valid;
    par_w_t  w;
    logic    w_valid;
    logic    b_ready;
    par_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } par_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    par_b_t b;
    logic   b_valid;
    logic   ar_ready;
    par_r_t r;
    logic   r_valid;
  } par_rsp_t;

  typedef struct packed {
    logic [AxilAddrWidth-1:0]   aw_addr;
    logic [2:0]                 aw_prot;
    logic                       aw_valid;
    logic [AxilDataWidth-1:0]   w_data;
    logic [AxilDataWidth/8-1:0] w_strb;
    logic                       w_valid;
    logic                       b_ready;
    logic [AxilAddrWidth-1:0]   ar_addr;
    logic [2:0]                 ar_prot;
    logic                       ar_valid;
    logic                       r_ready;
  } axil_req_t;

  typedef struct packed {
    logic                     aw_ready;
    logic                     w_ready;
    logic [1:0]               b_resp;
    logic                     b_valid;
    logic                     ar_ready;
    logic [AxilDataWidth-1:0] r_data;
    logic [1:0]               r_resp;
    logic                     r_valid;
  } axil_rsp_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // m_axi client numbers (ID bits [3:2])
  localparam int unsigned AxiClientCmd = 0;
  localparam int unsigned AxiClientMapc = 1;
  localparam int unsigned AxiClientJrnl = 2;
  localparam int unsigned AxiClientMount = 3;

  // ---------------------------------------------------------------------------
  // Die-operation port (one per channel)
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    DieRead    = 2'd0,
    DieProgram = 2'd1,
    DieErase   = 2'd2,
    DieStatus  = 2'd3
  } die_op_e;

  typedef enum logic [1:0] {
    DieOk        = 2'd0,
    DieUncorr    = 2'd1,
    DieProgFail  = 2'd2,
    DieEraseFail = 2'd3
  } die_status_e;

  typedef struct packed {
    logic [PlaneWidth-1:0] plane;
    logic [UnitWidth-1:0]  unit;
    logic [AddrWidth-1:0]  addr;
    oob_t                  oob;
  } die_unit_t;

  // count is the number of units in the operation (0 for ERASE and STATUS).
  // pf marks a power-fail program, which uses its own slot at the controller.
  typedef struct packed {
    die_op_e                   op;
    logic [DieWidth-1:0]       die;
    logic [MaxPlanes-1:0]      plane_mask;
    logic [BlockWidth-1:0]     block;
    logic [PageWidth-1:0]      page;
    logic [RetryWidth-1:0]     retry;
    cell_mode_e                cell_mode;
    logic                      oob_only;
    logic                      pf;
    logic [DieTagWidth-1:0]    tag;
    logic [ProgUnitCountWidth-1:0] count;
    die_unit_t                 first;
  } die_req_t;

  typedef struct packed {
    logic [DieTagWidth-1:0] tag;
    die_status_e            status;
  } die_rsp_t;

  typedef struct packed {
    logic [DieTagWidth-1:0] tag;
    logic [PlaneWidth-1:0]  plane;
    logic [UnitWidth-1:0]   unit;
    die_status_e            status;
    oob_t                   oob;
  } die_runit_t;

  // ---------------------------------------------------------------------------
  // Unit-to-unit interfaces
  // ---------------------------------------------------------------------------

  // Map cache
  typedef enum logic [2:0] {
    MapcRead   = 3'd0,
    MapcWrite  = 3'd1,
    MapcCas    = 3'd2,
    MapcSetBit = 3'd3,
    MapcClrBit = 3'd4,
    MapcClean  = 3'd5
  } mapc_op_e;

  localparam int unsigned NumMapcClients = 4;
  localparam int unsigned MapcClientLookup = 0;
  localparam int unsigned MapcClientUpd = 1;
  localparam int unsigned MapcClientGc = 2;
  localparam int unsigned MapcClientJrnl = 3;

  // addr is a word-aligned DRAM byte address. SETBIT and CLRBIT take the bit
  // number in wdata[4:0]. CLEAN takes the number of lines in wdata.
  typedef struct packed {
    mapc_op_e               op;
    logic [MapcIdWidth-1:0] id;
    logic [AddrWidth-1:0]   addr;
    logic [31:0]            wdata;
    logic [31:0]            expected;
  } mapc_req_t;

  // rdata is the word before the operation. ok is the CAS outcome and is set
  // for every other operation.
  typedef struct packed {
    logic [MapcIdWidth-1:0] id;
    logic [31:0]            rdata;
    logic                   ok;
  } mapc_rsp_t;

  // Map cache geometry and internal request entry
  localparam int unsigned MapcSets = 512;
  localparam int unsigned MapcWays = 4;
  localparam int unsigned MapcSetWidth = 9;
  localparam int unsigned MapcWayWidth = 2;
  localparam int unsigned MapcWordWidth = 3;
  localparam int unsigned MapcOffsetWidth = 5;
  localparam int unsigned MapcLineWidth = AddrWidth - MapcOffsetWidth;
  localparam int unsigned MapcTagWidth = MapcLineWidth - MapcSetWidth;
  localparam int unsigned MapcLineBits = 256;
  localparam int unsigned MapcMshrs = 16;
  localparam int unsigned MapcMshrWidth = 4;
  localparam int unsigned MapcEntries = 32;
  localparam int unsigned MapcEntryWidth = 5;
  localparam int unsigned MapcWbEntries = 16;
  localparam int unsigned MapcWbWidth = 4;
  localparam int unsigned MapcClientWidth = 2;

  typedef struct packed {
    mapc_op_e                   op;
    logic [MapcIdWidth-1:0]     id;
    logic [MapcClientWidth-1:0] client;
    logic [MapcWordWidth-1:0]   word;
    logic [31:0]                wdata;
    logic [31:0]                expected;
  } mapc_entry_t;

  // Map cache operation kinds in the lookup stages
  typedef enum logic [2:0] {
    MapcKindFill     = 3'd0,
    MapcKindClient   = 3'd1,
    MapcKindReplay   = 3'd2,
    MapcKindVictim   = 3'd3,
    MapcKindClean    = 3'd4,
    MapcKindCleanRsp = 3'd5
  } mapc_kind_e;

  typedef struct packed {
    mapc_kind_e               kind;
    logic [MapcLineWidth-1:0] line;
    mapc_entry_t              entry;
    logic [MapcMshrWidth-1:0] mshr;
    logic [MapcWayWidth-1:0]  way;
    logic [AxiDataWidth-1:0]  beat;
    logic                     half;
    logic                     last;
  } mapc_lookup_t;

  // Valid, dirty and pseudo-LRU bits of one map cache set
  typedef struct packed {
    logic [MapcWays-1:0] valid;
    logic [MapcWays-1:0] dirty;
    logic [2:0]          plru;
  } mapc_set_state_t;

  // Host read unit to the die scheduler
  typedef enum logic [1:0] {
    RdSrcHost  = 2'd0,
    RdSrcGc    = 2'd1,
    RdSrcPar   = 2'd2,
    RdSrcMount = 2'd3
  } rd_src_e;

  typedef struct packed {
    rd_src_e                src;
    logic [OpTagWidth-1:0]  tag;
    ppa_t                   ppa;
    logic [AddrWidth-1:0]   addr;
    logic                   oob_only;
  } rd_req_t;

  typedef struct packed {
    rd_src_e               src;
    logic [OpTagWidth-1:0] tag;
    ppa_t                  ppa;
    logic                  err;  // unrecoverable after every retry level
    oob_t                  oob;
    logic [AddrWidth-1:0]  addr;
  } rd_done_t;

  // Host write unit to the allocator
  typedef enum logic [1:0] {
    TempHot  = 2'd0,
    TempCold = 2'd1,
    TempGc   = 2'd2
  } temp_e;

  typedef struct packed {
    logic [TagWidth-1:0]    tag;
    logic                   part;
    temp_e                  temp;
    logic [MapIdxWidth-1:0] map_idx;
    logic [AddrWidth-1:0]   addr;
  } wr_unit_t;

  // Unit completion back to mw_cmd
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    status_e             status;
  } unit_done_t;

  // Program request from the allocator to the die scheduler. The die
  // scheduler reads the units from the allocator's slot RAM.
  typedef struct packed {
    logic [ProgSlotWidth-1:0]      slot;
    logic [ChWidth-1:0]            ch;
    logic [DieWidth-1:0]           die;
    logic [MaxPlanes-1:0]          plane_mask;
    logic [BlockWidth-1:0]         block;
    logic [PageWidth-1:0]          page;
    cell_mode_e                    cell_mode;
    logic [ProgUnitCountWidth-1:0] count;
  } prog_req_t;

  typedef struct packed {
    logic [ProgSlotWidth-1:0] slot;
    die_status_e              status;
  } prog_done_t;

  // Status of a program that the die scheduler answers without sending it,
  // because an earlier program of its die and block failed. A program never
  // returns UNCORRECTABLE, so the code is free on the program completion.
  localparam die_status_e ProgCancelled = DieUncorr;

  typedef struct packed {
    logic [ProgSlotWidth-1:0]    slot;
    logic [ProgUnitIdxWidth-1:0] index;
  } slot_rd_t;

  // Erase request to the die scheduler
  typedef struct packed {
    logic [OpTagWidth-1:0]  tag;
    logic [ChWidth-1:0]     ch;
    logic [DieWidth-1:0]    die;
    logic [MaxPlanes-1:0]   plane_mask;
    logic [BlockWidth-1:0]  block;
  } erase_req_t;

  typedef struct packed {
    logic [OpTagWidth-1:0] tag;
    die_status_e           status;  // per plane failures reported as DieEraseFail
    logic [MaxPlanes-1:0]  fail_mask;
  } erase_done_t;

  // Parity source unit and row close
  typedef struct packed {
    logic [AccWidth-1:0]      acc;
    logic [ProgSlotWidth-1:0] slot;
    logic [UnitWidth-1:0]     position;
    logic                     last;  // last source unit of this program
    logic [AddrWidth-1:0]     addr;
    oob_t                     oob;
    logic [BlockWidth-1:0]    block;   // row of the unit, for rebuilds in an open row
    logic [PageWidth-1:0]     page;
    logic [MemberWidth-1:0]   member;  // {ch, die, plane}
  } par_src_t;

  typedef struct packed {
    logic [AccWidth-1:0]      acc;
    logic [ProgSlotWidth-1:0] slot;  // parity page goes to this slot's scratch buffer
  } par_close_t;

  typedef struct packed {
    logic [AccWidth-1:0]      acc;
    logic [ProgSlotWidth-1:0] slot;
    oob_t [UnitsPerPlanePage-1:0] oob;
  } par_close_done_t;

  // Map update pipeline
  typedef enum logic [1:0] {
    UpdHost   = 2'd0,
    UpdReloc  = 2'd1,
    UpdTrim   = 2'd2,
    UpdReplay = 2'd3
  } upd_op_e;

  localparam int unsigned NumUpdSources = 4;
  localparam int unsigned UpdSrcWidth = 2;
  localparam int unsigned UpdSrcAlloc = 0;
  localparam int unsigned UpdSrcCmd = 1;
  localparam int unsigned UpdSrcJrnl = 2;
  localparam int unsigned UpdSrcGc = 3;

  // Effects of a replayed record whose item J lies below the record
  typedef struct packed {
    logic map;      // map segment of map_idx
    logic old_cnt;  // table segment of the old superblock
    logic new_cnt;  // table segment of the new superblock
    logic old_bit;  // bitmap segment of the old PPA
    logic new_bit;  // bitmap segment of the new PPA
  } replay_apply_t;

  // HOST and RELOC: map_idx gets new_ppa. RELOC also gives the expected old
  // entry. TRIM covers count units from map_idx. REPLAY carries a journal record
  // and the effects that apply.
  // A RELOC with lost set installs the lost entry instead of new_ppa.
  typedef struct packed {
    upd_op_e                op;
    logic [OpTagWidth-1:0]  tag;
    logic [MapIdxWidth-1:0] map_idx;
    ppa_t                   new_ppa;
    map_entry_t             expected;
    logic [UnitCountWidth-1:0] count;
    logic                   lost;
    jrec_t                  record;
    replay_apply_t          apply;
  } upd_req_t;

  // src is the UpdSrc* index of the request
  typedef struct packed {
    upd_op_e                op;
    logic [UpdSrcWidth-1:0] src;
    logic [OpTagWidth-1:0]  tag;
    logic                   ok;  // RELOC: CAS matched
  } upd_done_t;

  // Superblock table
  typedef enum logic [2:0] {
    SbFree     = 3'd0,
    SbOpen     = 3'd1,
    SbClosed   = 3'd2,
    SbVictim   = 3'd3,
    SbRetiring = 3'd4,
    SbBad      = 3'd5,
    SbSetAside = 3'd6
  } sb_state_e;

  typedef struct packed {
    logic [SbWidth-1:0] sb;
    logic               inc;  // 1: +1, 0: -1
  } cnt_upd_t;

  typedef struct packed {
    logic [SbWidth-1:0]         sb;
    sb_state_e                  state;
    logic                       part;
    logic [StreamWidth-1:0]     owner;
    logic [ValidCountWidth-1:0] capacity;
    logic [WriteSeqWidth-1:0]   close_seq;
    logic                       bump_erase;  // add one to the erase count
    logic                       load;  // mount: take count and erase_count as given
    logic [ValidCountWidth-1:0] count;
    logic [EraseCountWidth-1:0] erase_count;
  } sb_set_t;

  typedef struct packed {
    logic                       was_retiring;  // VICTIM taken over RETIRING
    logic [ValidCountWidth-1:0] count;
    logic [ValidCountWidth-1:0] capacity;
    logic [EraseCountWidth-1:0] erase_count;
    sb_state_e                  state;
    logic                       part;
    logic [StreamWidth-1:0]     owner;
    logic [WriteSeqWidth-1:0]   close_seq;
  } sb_entry_t;

  typedef struct packed {
    logic [SbWidth-1:0] base;  // index of entry 0
    sb_entry_t [ScanWidth-1:0] entry;
  } sb_scan_t;

  // Metadata unit write through the metadata stream
  typedef struct packed {
    logic [OpTagWidth-1:0] tag;
    logic [AddrWidth-1:0]  addr;
    oob_t                  oob;
  } meta_wr_t;

  typedef struct packed {
    logic [OpTagWidth-1:0] tag;
    ppa_t                  ppa;
    logic                  ok;
  } meta_done_t;

  // Failed program reported by the allocator's completion
  typedef struct packed {
    logic [StreamWidth-1:0] stream;
    logic [BlockWidth-1:0]  block;
    logic [PageWidth-1:0]   page;
    logic [DieIdWidth-1:0]  k;  // {die, ch}
    logic [MaxPlanes-1:0]   planes;
  } alloc_bad_t;

  // Unit offered to the allocator's intake, or requeued after a failed program
  typedef struct packed {
    logic [StreamWidth-1:0] stream;
    logic [OpTagWidth-1:0]  tag;
    logic [AddrWidth-1:0]   addr;
    oob_t                   oob;
    map_entry_t             expected;
  } alloc_unit_t;

  // Bad-block table
  typedef struct packed {
    logic [BlockWidth-1:0]  block;
    logic [MemberWidth-1:0] member;  // {ch, die, plane}
    logic                   bad;
  } bbt_wr_t;

  // Register block to mw_cmd and status
  typedef struct packed {
    logic [RingIdxWidth-1:0] sq_tail;
    logic                    sq_tail_set;
    logic [RingIdxWidth-1:0] cq_head;
    logic                    cq_head_set;
  } doorbell_t;

  // Interrupt causes
  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqFormatDone = 1;
  localparam int unsigned IrqMountDone = 2;
  localparam int unsigned IrqError = 3;
  localparam int unsigned IrqPowerFail = 4;
  localparam int unsigned IrqNoSpace = 5;
  localparam int unsigned IrqStatLimit = 6;
  localparam int unsigned IrqSpaceLow = 7;
  localparam int unsigned NumIrq = 8;

  // ---------------------------------------------------------------------------
  // Mount
  // ---------------------------------------------------------------------------

  // Metadata units carry epoch bits 15:8 in oob.aux bits 15:8
  localparam int unsigned MountEpochWidth = 16;
  // Read tags of the mount: bit 7 marks the replay's reads
  localparam int unsigned MountTagReplayBit = OpTagWidth - 1;
  // m_axi ID bits 1:0 inside the mount client
  localparam logic [1:0] MountIdSeq = 2'd0;
  localparam logic [1:0] MountIdDir = 2'd1;
  localparam logic [1:0] MountIdReplay = 2'd2;

  // Recovery directory, byte offsets from SCRATCH_BASE
  localparam logic [AddrWidth-1:0] DirLoadOffset = 40'h00_0040_0000;  // 8 x 4 KiB
  localparam logic [AddrWidth-1:0] DirReplayOffset = 40'h00_0040_8000;  // 8 x 4 KiB
  localparam logic [AddrWidth-1:0] DirSmallOffset = 40'h00_0041_0000;  // 16 x 16 B
  localparam logic [AddrWidth-1:0] DirBitmapOffset = 40'h00_0048_0000;  // 32768 x 16 B
  localparam logic [AddrWidth-1:0] DirMapOffset = 40'h00_0100_0000;  // 2^20 x 16 B
  localparam logic [AddrWidth-1:0] DirListOffset = 40'h00_0200_0000;  // up to 2^23 x 16 B
  localparam logic [AddrWidth-1:0] DirJournalOffset = 40'h00_0A00_0000;  // 2^K x 8 B
  localparam int unsigned DirSlotPart = 8;
  localparam int unsigned DirSlotBbt = 9;

  // Journal slots are keyed by the low K bits of a unit's first sequence, with K
  // from the span of the first sequences found. The slot keeps bits 31:15, so K is
  // at least 15.
  localparam int unsigned JrnlKeyMin = 15;
  localparam int unsigned JrnlKeyMax = 31;
  localparam int unsigned JrnlKeyWidth = 5;
  localparam int unsigned JrnlHighWidth = JrnlSeqWidth - JrnlKeyMin;
  // Units of the metadata range, counted in groups of four: up to 2048 superblocks
  // of 63 x 2048 groups
  localparam int unsigned MetaUnitsWidth = 30;
  // A range of more than 2^21 groups can hold a journal span that 32-bit
  // sequences no longer order
  localparam int unsigned MetaGroupsMax = 1 << 21;

  // Item slot, 16 bytes
  typedef struct packed {
    logic [MountEpochWidth-1:0]    epoch;
    logic [WriteSeqWidth-1:0] seq;
    logic [JrnlSeqWidth-1:0]  label;
    logic                     valid;
    logic                     reserved_0;
    ppa_t                     ppa;
  } dir_item_t;

  // Journal slot, 8 bytes
  typedef struct packed {
    logic                       valid;
    ppa_t                       ppa;
    logic [MountEpochWidth-1:0] epoch;
    logic [JrnlHighWidth-1:0]   seq_high;  // first sequence bits 31:15
  } dir_jrnl_t;

  // Figures of the configuration, registered from cfg_t while a mount runs
  localparam int unsigned MapSegWidth = 20;

  typedef struct packed {
    logic [1:0]                  map_on;
    logic [1:0][MapSegWidth-1:0] seg_first;
    logic [1:0][MapSegWidth-1:0] seg_last;
    logic [1:0][MapIdxWidth-1:0] index_first;
    logic [1:0][MapIdxWidth-1:0] index_last;
    logic [4:0]                  bitmap_segs;  // per superblock
    logic [3:0]                  sbt_segs;
    logic [2:0]                  bbt_segs;
    logic [JrnlKeyWidth-1:0]     jrnl_key;  // K
    logic [JrnlSeqWidth-1:0]     jrnl_mask;  // 2^K - 1
    logic                        jrnl_too_long;  // the range can hold 2^31 records or more
    logic [AddrWidth-1:0]        small_base;
    logic [AddrWidth-1:0]        list_base;
    logic [AddrWidth-1:0]        bitmap_slot_base;
    logic [AddrWidth-1:0]        map_slot_base;
    logic [AddrWidth-1:0]        jrnl_slot_base;
    logic [AddrWidth-1:0]        load_base;
    logic [AddrWidth-1:0]        map_base;
    logic [AddrWidth-1:0]        bitmap_base;
    logic [SbWidth-1:0]          meta_first;
    logic [SbWidth-1:0]          meta_last;
    logic [SbWidth:0]            meta_count;
  } mount_cfg_t;

  // Directory lookup of the replay. kind is a checkpoint kind or OobJournal.
  typedef struct packed {
    oob_kind_e               kind;
    logic [JrnlSeqWidth-1:0] key;
  } dir_req_t;

  typedef struct packed {
    logic                    found;
    logic [JrnlSeqWidth-1:0] label;  // J, or the first sequence of a journal unit
    ppa_t                    ppa;
    logic [MountEpochWidth-1:0]   epoch;
  } dir_rsp_t;

  // Owner of a directory answer in the replay
  typedef enum logic [1:0] {
    ReplayOwnSetup,
    ReplayOwnUnit,
    ReplayOwnRecord
  } replay_owner_e;

  typedef struct packed {
    replay_owner_e owner;
    dir_rsp_t      rsp;
  } replay_answer_t;

  // What the sequencer hands the replay at its start
  typedef struct packed {
    logic [JrnlSeqWidth-1:0]  oldest_label;
    logic                     start_found;
    ppa_t                     start_ppa;
    logic [JrnlSeqWidth-1:0]  start_seq;
    logic [MountEpochWidth-1:0]    start_epoch;
    logic [MountEpochWidth-1:0]    newest_epoch;
    logic [WriteSeqWidth-1:0] write_seq;  // after the highest metadata write sequence
  } mount_ctx_t;

  // End of the walk
  typedef struct packed {
    logic [JrnlSeqWidth-1:0]  end_seq;
    logic [WriteSeqWidth-1:0] write_seq;
  } mount_end_t;

  function automatic logic [MountEpochWidth-1:0] oob_epoch(input oob_t oob);
    return {oob.aux[15:8], oob.epoch};
  endfunction

  function automatic logic epoch_newer(input logic [MountEpochWidth-1:0] b,
                                       input logic [MountEpochWidth-1:0] a);
    logic [MountEpochWidth-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[MountEpochWidth-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Garbage collection
  // ---------------------------------------------------------------------------

  // Erase tags: the top bit tells a GC erase from a metadata erase
  localparam int unsigned EraseTagGcBit = OpTagWidth - 1;

  // Relocation unit to the partition's GC stream. The data sits at addr in
  // scratch. expected is the map entry that GC checked against the source,
  // and the unit commits by RELOC against it.
  typedef struct packed {
    logic [OpTagWidth-1:0]  tag;
    logic                   part;
    logic [MapIdxWidth-1:0] map_idx;
    logic [AddrWidth-1:0]   addr;
    map_entry_t             expected;
  } gc_unit_t;

  // End of one relocation. committed is clear when the CAS failed or the unit
  // could not be placed, and the map then stays as the host left it.
  typedef struct packed {
    logic [OpTagWidth-1:0] tag;
    logic                  committed;
  } gc_unit_done_t;

  // Per-partition pacing events from the allocator, one cycle each
  typedef struct packed {
    logic [1:0] host_placed;   // a host unit got a location
    logic [1:0] gc_placed;     // a GC unit got a location
    logic [1:0] host_waiting;  // a host unit waits for debt or a superblock
  } pace_evt_t;

  // GC state of each partition, to the allocator
  typedef struct packed {
    logic [1:0] units_pending;  // GC still has units to come, so its stream is not padded
    logic [1:0] no_victim;      // none eligible and none in collection
    logic [1:0] last_fit;       // the victims' units need the last free superblock and fit in it
    logic [1:0] stalled;        // every victim in collection ended its last pass without progress
  } gc_part_status_t;

  // Units left in each partition's open GC superblock, to GC
  typedef logic [1:0][ValidCountWidth-1:0] gc_room_t;

  // Victims in collection at once, and scratch unit buffers
  localparam int unsigned NumGcVictims = 4;
  localparam int unsigned GcVictimWidth = 2;
  localparam int unsigned NumGcBuffers = 256;
  localparam int unsigned GcBufWidth = 8;
  localparam int unsigned GcBufCountWidth = GcBufWidth + 1;
  // Units of room for GC copies: free superblocks times a superblock's units
  localparam int unsigned GcRoomWidth = ValidCountWidth + SbWidth + 1;

  // Statistics pulses, one cycle each
  typedef struct packed {
    logic victim;        // a superblock became a victim
    logic relocated;     // a relocation committed
    logic cas_failed;    // a relocation ended uncommitted
    logic erased;        // a victim was erased and set FREE
    logic erase_failed;  // an erase returned ERASE_FAIL
    logic lost;          // a unit was committed as LOST
    logic set_aside;     // a victim was set aside
  } gc_stat_t;

  // Source unit that stayed uncorrectable, or whose OOB names no unit of the partition
  typedef struct packed {
    logic [GcBufWidth-1:0]    buf_id;
    logic [GcVictimWidth-1:0] ctx;
    logic                     part;
    ppa_t                     ppa;
  } gc_lost_t;

  // Victim handed from the context table to the erase
  typedef struct packed {
    logic [GcVictimWidth-1:0]   ctx;
    logic [SbWidth-1:0]         sb;
    logic                       part;
    logic [EraseCountWidth-1:0] erase_count;
    logic [MaxMembers-1:0]      mask;
  } gc_victim_t;


  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  localparam int unsigned RetryLevels = (1 << RetryWidth) - 1;
  localparam int unsigned StatWideWidth = 32;
  localparam int unsigned StatNarrowWidth = 16;
  localparam int unsigned StatWaitWidth = 16;

  // Map-cache lookup outcome of one client request, one cycle each
  typedef struct packed {
    logic hit;
    logic miss;  // also a request merged into a pending miss
  } mapc_stat_t;

  // Events counted by the register block, one cycle each. host_trim carries
  // the unit count of a TRIM request, and retry_level the level of the retry
  // read issued on each channel.
  typedef struct packed {
    logic                                   host_read;
    logic                                   host_write;
    logic [UnitCountWidth-1:0]              host_trim;
    mapc_stat_t                             mapc;
    logic                                   jrnl_prog;
    logic                                   ckpt_prog;
    logic [1:0]                             host_waiting;
    logic                                   gc_victim;
    logic                                   gc_relocated;
    logic                                   gc_cas_failed;
    logic                                   erase;
    logic                                   erase_failed;
    logic                                   prog_failed;
    logic [MaxChannels-1:0]                 retry;
    logic [MaxChannels-1:0][RetryWidth-1:0] retry_level;
    logic                                   lost;
    logic                                   recon;
    logic                                   gc_set_aside;
  } stat_evt_t;

  // ---------------------------------------------------------------------------
  // Checkpoint, power fail and mount
  // ---------------------------------------------------------------------------


  // ---------------------------------------------------------------------------
  // Reconstruction and failure policy
  // ---------------------------------------------------------------------------


  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [MemberWidth-1:0] member_of(input ppa_t ppa);
    return {ppa.ch, ppa.die, ppa.plane};
  endfunction

  // Members that the geometry has, index {ch, die, plane}
  function automatic logic [MaxMembers-1:0] geometry_members(input cfg_t cfg);
    logic [MaxMembers-1:0] present;
    for (int m = 0; m < MaxMembers; m++) begin
      logic [MemberWidth-1:0] member;
      member = MemberWidth'(m);
      present[m] = ({1'b0, member[MemberWidth-1-:ChWidth]} < cfg.channels) &&
                   ({1'b0, member[PlaneWidth+:DieWidth]} < cfg.dies_per_ch) &&
                   ({1'b0, member[0+:PlaneWidth]} < cfg.planes);
    end
    return present;
  endfunction

  // Dies of a row that carry data in a metadata superblock that has lost one
  // die. With one plane the last die of a row holds the parity alone.
  function automatic logic [MemberWidth:0] meta_dies_kept(input cfg_t cfg);
    logic [MemberWidth:0] dies;
    logic [MemberWidth:0] cut;
    dies = (MemberWidth + 1)'(cfg.channels) * (MemberWidth + 1)'(cfg.dies_per_ch);
    cut  = (cfg.planes == 2'd1) ? (MemberWidth + 1)'(2) : (MemberWidth + 1)'(1);
    return (dies > cut) ? dies - cut : '0;
  endfunction

  // Die programs of n items while the metadata log is short: one for each
  // batch of four copies, one for the journal unit that the batch waits for,
  // and two open when the log goes short
  localparam int unsigned MetaProgWidth = 32;

  function automatic logic [MetaProgWidth-1:0] meta_short_programs(input logic [MetaProgWidth-1:0] items);
    return ((items + MetaProgWidth'(3)) >> 2 << 1) + MetaProgWidth'(2);
  endfunction

  // Lowest unit set in a plane page mask
  function automatic logic [UnitWidth-1:0] lowest_unit(input logic [UnitsPerPlanePage-1:0] mask);
    logic [UnitWidth-1:0] index;
    index = '0;
    for (int u = UnitsPerPlanePage - 1; u >= 0; u--) begin
      if (mask[u]) begin
        index = UnitWidth'(u);
      end
    end
    return index;
  endfunction

  // Journal sequence a is at or past b (serial arithmetic)
  function automatic logic seq_reached(input logic [JrnlSeqWidth-1:0] a,
                                       input logic [JrnlSeqWidth-1:0] b);
    logic [JrnlSeqWidth-1:0] diff;
    diff = a - b;
    return ~diff[JrnlSeqWidth-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Interfaces between submodules of one unit
  // ---------------------------------------------------------------------------

  // Superblock list: a bucket list or a free list of one partition
  typedef struct packed {
    logic                   bucket_list;  // 0: free list
    logic                   part;
    logic [BucketWidth-1:0] bucket;
  } blk_list_t;

  typedef struct packed {
    logic               remove;
    logic               insert;
    blk_list_t          target;
    logic               from_bucket;  // expected kind of the list left
    logic [SbWidth-1:0] sb;
  } blk_list_op_t;

  // Unit transfer owed after a die-operation header
  typedef struct packed {
    logic                          read;
    logic                          pf;    // units come from the journal's power-fail flush
    logic [DieWidth-1:0]           die;
    logic [UnitsPerPlanePage-1:0]  mask;
    logic [ProgSlotWidth-1:0]      slot;
    logic [ProgUnitCountWidth-1:0] count;
  } die_job_t;

  // Read group of one plane page waiting for its die
  typedef struct packed {
    logic [BlockWidth-1:0] block;
    logic [PageWidth-1:0]  page;
    logic [PlaneWidth-1:0] plane;
    logic                  oob_only;
  } die_rd_key_t;

  typedef struct packed {
    rd_src_e               src;
    logic [OpTagWidth-1:0] tag;
    logic [AddrWidth-1:0]  addr;
  } die_rd_unit_t;

  // Final read unit taken from a channel, before its payload lookup returns
  typedef struct packed {
    ppa_t ppa;
    logic err;
    oob_t oob;
  } die_rd_result_t;

  // Queued program or erase as kept in RAM. Its block and planes are also
  // kept in flops for the failure compare.
  typedef struct packed {
    logic [OpTagWidth-1:0]         id;  // program slot or erase tag
    logic [MaxPlanes-1:0]          plane_mask;
    logic [BlockWidth-1:0]         block;
    logic [PageWidth-1:0]          page;
    cell_mode_e                    cell_mode;
    logic [ProgUnitCountWidth-1:0] count;
  } die_pe_payload_t;

  // Program slot unit RAM word. expected is the RELOC compare value of a GC unit.
  typedef struct packed {
    die_unit_t              unit;
    logic [OpTagWidth-1:0]  tag;
    map_entry_t             expected;
  } alloc_slot_entry_t;

endpackage
