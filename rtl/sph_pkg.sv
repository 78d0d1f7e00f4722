// Sphene-VPU shared parameters and types

package sph_pkg;

  // Build selection
  typedef enum logic {
    BuildLarge,
    BuildSmall
  } build_e;

`ifdef SPH_BUILD_SMALL
  localparam build_e Build = BuildSmall;
`else
  localparam build_e Build = BuildLarge;
`endif

  localparam bit Small = (Build == BuildSmall);

  // Sizes of both builds
  localparam int NumCtx = Small ? 2 : 4;
  localparam int NumLg = Small ? 2 : 4;
  localparam int LanesPerLg = Small ? 2 : 4;
  localparam int NumLanes = NumLg * LanesPerLg;
  localparam int Vlen = Small ? 1024 : 4096;
  localparam int NumPorts = Small ? 1 : 2;
  localparam int NumRdTrk = Small ? 64 : 128;
  localparam int NumWrTrk = Small ? 32 : 64;
  localparam int NumSdbSlots = Small ? 8 : 32;

  // Sizes common to both builds
  localparam int RowsPerReg = 4;
  localparam int PrivRegsPerCtx = 40;
  localparam int NumSharedRegs = 32;
  localparam int NumArchRegs = 32;
  localparam int NumPregs = NumCtx * PrivRegsPerCtx + NumSharedRegs;
  localparam int SharedBase = NumCtx * PrivRegsPerCtx;
  localparam int RsEntries = 16;
  localparam int RobEntries = 32;
  localparam int IqEntries = 16;
  localparam int SorterWidth = 16;
  localparam int IdxJobSlots = 4;
  localparam int MoqEntries = 32;
  localparam int XluJobsPerCtx = 1;

  // Widths
  localparam int AddrW = 48;
  localparam int XlenW = 64;
  localparam int WordW = 64;
  localparam int LineBytes = 64;
  localparam int LineW = LineBytes * 8;
  localparam int InterleaveBytes = 256;
  localparam int AxiDataW = 512;
  localparam int AxiStrbW = AxiDataW / 8;
  localparam int ArIdW = $clog2(NumRdTrk);
  localparam int AwIdW = $clog2(NumWrTrk);
  localparam int RowW = NumLanes * WordW;
  localparam int LgRowW = LanesPerLg * WordW;
  localparam int LgHalves = LanesPerLg * 2;
  localparam int RowHalves = NumLanes * 2;
  localparam int MaxElemsPerReg = Vlen / 32;
  localparam int VlMax = Vlen * 8 / 32;
  localparam int CtxW = $clog2(NumCtx);
  localparam int PregW = $clog2(NumPregs);
  localparam int RobW = $clog2(RobEntries);
  localparam int MoqW = $clog2(MoqEntries);
  localparam int SdbW = $clog2(NumSdbSlots);
  localparam int RowIdxW = $clog2(RowsPerReg);
  localparam int LgIdW = (NumLg > 1) ? $clog2(NumLg) : 1;
  localparam int PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int VlW = $clog2(VlMax + 1);
  localparam int ElemW = $clog2(VlMax);
  localparam int VstartW = $clog2(Vlen);
  localparam int RegElemW = $clog2(MaxElemsPerReg + 1);
  localparam int EpochW = 3;
  localparam int CoreTagW = 8;
  localparam int WeightW = 4;
  localparam int CreditW = 8;
  localparam int FflagsW = 5;
  localparam int CauseW = 5;
  localparam int ElemOpsW = $clog2(MaxElemsPerReg + 1);

  // Scalar types
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [PregW-1:0] preg_t;
  typedef logic [RobW-1:0] rob_idx_t;
  typedef logic [MoqW-1:0] moq_idx_t;
  typedef logic [SdbW-1:0] sdb_idx_t;
  typedef logic [RowIdxW-1:0] row_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [VlW-1:0] vl_t;
  typedef logic [ElemW-1:0] elem_t;
  typedef logic [VstartW-1:0] vstart_t;
  typedef logic [RegElemW-1:0] reg_elem_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [XlenW-1:0] xlen_t;
  typedef logic [4:0] areg_t;
  typedef logic [LgIdW-1:0] lg_id_t;
  typedef logic [FflagsW-1:0] fflags_t;
  typedef logic [CauseW-1:0] cause_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [LgRowW-1:0] lg_row_data_t;
  typedef logic [LgHalves-1:0] lg_halves_t;
  typedef logic [LgRowW/8-1:0] lg_bytes_t;

  // Exception causes reported on the completion channel
  localparam cause_t CauseIllegal = 5'd2;
  localparam cause_t CauseLoadMisaligned = 5'd4;
  localparam cause_t CauseLoadAccess = 5'd5;
  localparam cause_t CauseStoreMisaligned = 5'd6;
  localparam cause_t CauseStoreAccess = 5'd7;

  // vtype as held by decode (vill kept apart)
  typedef struct packed {
    logic vma;
    logic vta;
    logic [2:0] vsew;
    logic [2:0] vlmul;
  } vtype_t;

  // Functional unit classes
  typedef enum logic [2:0] {
    FuNone,
    FuAlu,
    FuMul,
    FuFma,
    FuFmisc,
    FuLoad,
    FuStore,
    FuXlu
  } fu_e;

  // Micro-op operations
  typedef enum logic [6:0] {
    OpNop,
    // integer ALU
    OpAdd,
    OpSub,
    OpRsub,
    OpAnd,
    OpOr,
    OpXor,
    OpSll,
    OpSrl,
    OpSra,
    OpMseq,
    OpMsne,
    OpMsltu,
    OpMslt,
    OpMsleu,
    OpMsle,
    OpMsgtu,
    OpMsgt,
    OpMinu,
    OpMin,
    OpMaxu,
    OpMax,
    OpMerge,
    OpMergeInv,
    OpMv,
    OpId,
    OpMvSx,
    OpCopy,
    OpMaskAnd,
    OpMaskNand,
    OpMaskAndn,
    OpMaskXor,
    OpMaskOr,
    OpMaskNor,
    OpMaskOrn,
    OpMaskXnor,
    // multiplier
    OpMul,
    OpMulh,
    OpMulhu,
    OpMulhsu,
    OpMacc,
    OpNmsac,
    OpMadd,
    OpNmsub,
    // FMA
    OpFadd,
    OpFsub,
    OpFrsub,
    OpFmul,
    OpFmacc,
    OpFnmacc,
    OpFmsac,
    OpFnmsac,
    OpFmadd,
    OpFnmadd,
    OpFmsub,
    OpFnmsub,
    // FP misc
    OpFmin,
    OpFmax,
    OpMfeq,
    OpMfne,
    OpMflt,
    OpMfle,
    OpMfgt,
    OpMfge,
    OpFsgnj,
    OpFsgnjn,
    OpFsgnjx,
    OpFclass,
    OpFcvtXuF,
    OpFcvtXF,
    OpFcvtRtzXuF,
    OpFcvtRtzXF,
    OpFcvtFXu,
    OpFcvtFX,
    OpFmerge,
    OpFmvSf,
    // memory
    OpLoad,
    OpStore,
    OpFence,
    // cross-lane
    OpMaskDist,
    OpMvXs,
    OpFmvFs,
    OpCpop,
    OpFirst,
    OpRedsum,
    OpRedand,
    OpRedor,
    OpRedxor,
    OpRedminu,
    OpRedmin,
    OpRedmaxu,
    OpRedmax,
    OpFredusum,
    OpFredosum,
    OpFredmin,
    OpFredmax,
    OpRgather,
    OpRgatherX,
    OpCompress,
    OpMaskPack,
    // decode only
    OpVset,
    OpCsr,
    OpIllegal
  } op_e;

  // Memory access modes
  typedef enum logic [2:0] {
    MemUnit,
    MemStrided,
    MemIdxOrd,
    MemIdxUnord,
    MemWhole,
    MemMask,
    MemFence
  } mem_mode_e;

  // Transfer row kinds
  typedef enum logic [1:0] {
    XferStore,
    XferIndex,
    XferMask
  } xfer_e;

  // Renamed micro-op, issue to the RS banks, the LSQ and the XLU
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    op_e op;
    fu_e fu;
    logic sew64;
    logic [2:0] frm;
    logic masked;
    logic [2:0] uop_idx;
    logic uop_last;
    logic vd_valid;
    preg_t vd;
    logic old_valid;
    preg_t old_vd;
    logic vs1_valid;
    preg_t vs1;
    logic vs2_valid;
    preg_t vs2;
    logic vs3_valid;
    preg_t vs3;
    preg_t v0;
    xlen_t scalar;
    reg_elem_t body_start;
    reg_elem_t body_end;
    moq_idx_t moq;
    logic idx_valid;
    preg_t idx0;
    preg_t idx1;
    row_t idx_first_row;
    logic [3:0] idx_rows;
  } uop_t;

  // Memory descriptor, decode to LSQ in program order
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    logic store;
    mem_mode_e mode;
    logic eew64;
    logic idx64;
    logic sew64;
    addr_t base;
    xlen_t stride;
    vl_t vl;
    vl_t vstart;
    logic [3:0] nregs;
    logic masked;
    logic fof;
    logic early;
  } mem_desc_t;

  // Fault-only-first result, LSQ to decode
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic trap;
    vl_t  vl;
  } fof_done_t;

  // Arithmetic row step, RS bank to lane group
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    op_e op;
    fu_e fu;
    logic sew64;
    logic [2:0] frm;
    row_t row;
    logic last;
    preg_t vd;
    logic rd_vs1;
    preg_t vs1;
    logic rd_vs2;
    preg_t vs2;
    logic rd_vs3;
    preg_t vs3;
    xlen_t scalar;
    logic [2:0] uop_idx;
    lg_halves_t active;
  } lg_op_t;

  // Transfer row step, RS bank to lane group
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    xfer_e kind;
    preg_t src;
    row_t row;
    logic last;
  } lg_xfer_t;

  // Transfer row data, lane group to LSQ
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    xfer_e kind;
    row_t row;
    logic last;
    lg_row_data_t data;
  } xfer_data_t;

  // Row-ready event
  typedef struct packed {
    logic  valid;
    preg_t preg;
    row_t  row;
  } row_evt_t;

  // Register allocation, rename to every lane group scoreboard
  typedef struct packed {
    logic  valid;
    preg_t preg;
  } preg_alloc_t;

  // Slice completion, lane group to CTU
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    fflags_t fflags;
  } lg_done_t;

  // VRF row write, LSQ or XLU to lane group
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    preg_t preg;
    row_t row;
    lg_row_data_t data;
    lg_halves_t half_en;
    lg_bytes_t keep_bytes;
  } vrf_wr_t;

  // Final delivered set of one load row slice, LSQ to RS bank
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    row_t row;
    lg_halves_t delivered;
    logic [15:0] end_byte;
  } row_post_t;

  // VRF row read, XLU to lane group
  typedef struct packed {
    logic  valid;
    preg_t preg;
    row_t  row;
  } vrf_rd_t;

  // Compare bits of one row slice, lane group to XLU
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    logic [2:0] uop_idx;
    row_t row;
    lg_halves_t active;
    lg_halves_t bits;
  } cmp_bits_t;

  // Mask bits of one micro-op, XLU to RS banks and LSQ
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    rob_idx_t rob;
    logic [MaxElemsPerReg-1:0] bits;
  } mask_dist_t;

  // Completion, XLU to CTU
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    xlen_t scalar;
    fflags_t fflags;
  } xlu_done_t;

  // Completion, LSQ to CTU
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    logic fault;
    cause_t cause;
    vstart_t fault_elem;
  } lsq_done_t;

  // ROB allocation, rename to CTU
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    logic first;
    logic last;
    logic [CoreTagW-1:0] tag;
    logic wait_lg;
    logic wait_lsq;
    logic wait_xlu;
    logic vd_valid;
    areg_t arch_vd;
    preg_t vd;
    preg_t old_vd;
    logic store;
    logic mem;
    logic trap;
    cause_t cause;
    logic vset;
    logic fof;
    vtype_t vtype;
    logic vill;
    vl_t vl;
    logic vstart_write;
    vstart_t vstart_next;
    logic has_scalar;
    xlen_t scalar;
    logic [ElemOpsW-1:0] elem_ops;
  } rob_alloc_t;

  // Commit of one micro-op, CTU to rename and LSQ
  typedef struct packed {
    logic valid;
    rob_idx_t rob;
    logic vd_valid;
    areg_t arch_vd;
    preg_t vd;
    preg_t old_vd;
    logic store;
    logic mem;
    logic last;
  } commit_t;

  // Context flush, CTU to every unit
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    vtype_t vtype;
    logic vill;
    vl_t vl;
    vstart_t vstart;
  } flush_t;

  // Imprecise store error, LSQ to CTU and configuration
  typedef struct packed {
    logic  valid;
    ctx_t  ctx;
    addr_t addr;
  } store_err_t;

  // Sorter group, LSQ to sorter
  typedef struct packed {
    logic  valid;
    addr_t addr;
    elem_t elem;
  } isc_elem_t;

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    logic store;
    logic [7:0] tag;
    logic eew64;
    isc_elem_t [SorterWidth-1:0] elems;
  } isc_in_t;

  // Sorted and merged group, sorter to LSQ
  typedef struct packed {
    logic valid;
    addr_t addr;
    elem_t elem;
    logic line_head;
    logic dup_drop;
    logic [SorterWidth-1:0] line_members;
  } isc_slot_t;

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    logic store;
    logic [7:0] tag;
    logic eew64;
    logic any_valid;
    addr_t min_addr;
    addr_t max_addr;
    isc_slot_t [SorterWidth-1:0] slots;
  } isc_out_t;

  // Nominal lane group latencies, op accepted to VRF write
  localparam int LatAlu = 4;
  localparam int LatMul = 6;
  localparam int LatFma = 10;
  localparam int LatFmisc = 6;

  // Per-context configuration
  typedef struct packed {
    logic enable;
    addr_t win_base;
    addr_t win_bound;
    weight_t weight;
    logic [CreditW-1:0] burst_credit;
    logic [5:0] preg_shared_cap;
    logic [4:0] rs_min;
    logic [4:0] rs_cap;
    logic [7:0] rdtrk_min;
    logic [7:0] rdtrk_cap;
    logic [6:0] wrtrk_min;
    logic [6:0] wrtrk_cap;
    logic [4:0] sdb_min;
    logic [4:0] sdb_cap;
    logic irq_en;
  } ctx_cfg_t;

  // Core issue channel payload
  typedef struct packed {
    logic [31:0] insn;
    xlen_t rs1;
    xlen_t rs2;
    xlen_t fscalar;
    logic [2:0] frm;
    logic [CoreTagW-1:0] tag;
  } core_issue_t;

  // Core completion channel payload
  typedef struct packed {
    logic [CoreTagW-1:0] tag;
    logic trap;
    cause_t cause;
    vstart_t vstart;
    xlen_t scalar;
    logic vl_valid;
    vl_t vl;
    fflags_t fflags;
    logic store_err;
  } core_cmpl_t;

  // AXI4 channels
  typedef struct packed {
    logic [ArIdW-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ar_t;

  typedef struct packed {
    logic [ArIdW-1:0] id;
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    logic [AwIdW-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_aw_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AwIdW-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // APB4 request
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [31:0] prdata;
    logic pslverr;
  } apb_rsp_t;

endpackage
