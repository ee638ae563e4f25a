// ============================================================================
// ncv_pkg.sv
// Shared configuration, micro-op and interface types
// ============================================================================

package ncv_pkg;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    int unsigned vlen;
    int unsigned elen;
    int unsigned lanes;
    int unsigned xlen;
    int unsigned arch_regs;
    int unsigned phys_regs;
    int unsigned rob_entries;
    int unsigned checkpoints;
    int unsigned issue_queues;
    int unsigned queue_entries;
    int unsigned read_ids;
    int unsigned write_ids;
    int unsigned tlb_entries;
    int unsigned tlb_misses;
    int unsigned load_beats;
    int unsigned store_beats;
    int unsigned store_addr_entries;
    int unsigned paddr_width;
    int unsigned vaddr_width;
    int unsigned axi_data_width;
    int unsigned stream_beats;
    int unsigned sequencer_slots;
  } ncv_cfg_t;

  localparam ncv_cfg_t NcvCfg = '{
      vlen:               512,
      elen:               64,
      lanes:              4,
      xlen:               64,
      arch_regs:          32,
      phys_regs:          64,
      rob_entries:        32,
      checkpoints:        4,
      issue_queues:       4,
      queue_entries:      8,
      read_ids:           48,
      write_ids:          16,
      tlb_entries:        16,
      tlb_misses:         2,
      load_beats:         64,
      store_beats:        64,
      store_addr_entries: 512,
      paddr_width:        56,
      vaddr_width:        64,
      axi_data_width:     256,
      stream_beats:       4,
      sequencer_slots:    3
  };

  // Widths of the shared types follow the default configuration. A unit
  // that takes Cfg checks it against these with an elaboration assertion.
  localparam int unsigned Vlen           = NcvCfg.vlen;
  localparam int unsigned Elen           = NcvCfg.elen;
  localparam int unsigned NumLanes       = NcvCfg.lanes;
  localparam int unsigned Xlen           = NcvCfg.xlen;
  localparam int unsigned LaneBits       = Elen;
  localparam int unsigned BeatBits       = NumLanes * LaneBits;
  localparam int unsigned BeatBytes      = BeatBits / 8;
  localparam int unsigned BeatsPerReg    = Vlen / BeatBits;
  localparam int unsigned MaxGroup       = 8;
  localparam int unsigned MaxGroupBeats  = MaxGroup * BeatsPerReg;
  localparam int unsigned NumArchRegs    = NcvCfg.arch_regs;
  localparam int unsigned NumPhysRegs    = NcvCfg.phys_regs;
  localparam int unsigned RobEntries     = NcvCfg.rob_entries;
  localparam int unsigned NumCheckpoints = NcvCfg.checkpoints;
  localparam int unsigned NumQueues      = NcvCfg.issue_queues;
  localparam int unsigned QueueEntries   = NcvCfg.queue_entries;
  localparam int unsigned NumReadIds     = NcvCfg.read_ids;
  localparam int unsigned NumWriteIds    = NcvCfg.write_ids;
  localparam int unsigned PaddrW         = NcvCfg.paddr_width;
  localparam int unsigned VaddrW         = NcvCfg.vaddr_width;
  localparam int unsigned AxiDataW       = NcvCfg.axi_data_width;
  localparam int unsigned AxiStrbW       = AxiDataW / 8;
  localparam int unsigned PageOffsetW    = 12;
  localparam int unsigned VpnW           = VaddrW - PageOffsetW;
  localparam int unsigned PpnW           = PaddrW - PageOffsetW;

  localparam int unsigned AregW          = $clog2(NumArchRegs);
  localparam int unsigned PregW          = $clog2(NumPhysRegs);
  localparam int unsigned RobIdxW        = $clog2(RobEntries);
  localparam int unsigned RobIdW         = RobIdxW + 1;
  localparam int unsigned TagW           = $clog2(NumCheckpoints);
  localparam int unsigned VlW            = $clog2(Vlen) + 1;
  localparam int unsigned ElemW          = $clog2(Vlen);
  localparam int unsigned BeatIdxW       = $clog2(MaxGroupBeats);
  localparam int unsigned AxiIdW         = $clog2(NumReadIds);
  localparam int unsigned OpW            = 7;
  localparam int unsigned MaxBeatElems   = BeatBytes;

  // VRF banks are {preg[0], beat}
  localparam int unsigned NumBanks       = 2 * BeatsPerReg;
  localparam int unsigned VrfRows        = NumPhysRegs / 2;
  localparam int unsigned VrfReadLatency = 2;

  // --------------------------------------------------------------------------
  // Basic types
  // --------------------------------------------------------------------------

  typedef logic [AregW-1:0]          areg_t;
  typedef logic [PregW-1:0]          preg_t;
  typedef logic [RobIdW-1:0]         rob_id_t;
  typedef logic [RobIdxW-1:0]        rob_idx_t;
  typedef logic [TagW-1:0]           tag_t;
  typedef logic [NumCheckpoints-1:0] tag_set_t;
  typedef logic [VlW-1:0]            vl_t;
  typedef logic [ElemW-1:0]          elem_idx_t;
  typedef logic [BeatIdxW-1:0]       beat_idx_t;
  typedef logic [BeatBits-1:0]       beat_t;
  typedef logic [NumLanes-1:0]       lane_mask_t;
  typedef logic [Xlen-1:0]           xlen_t;
  typedef logic [OpW-1:0]            op_t;
  typedef logic [4:0]                fflags_t;

  // --------------------------------------------------------------------------
  // vtype and element widths
  // --------------------------------------------------------------------------

  // vtype as the host's CSR holds it, without the reserved bits
  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    logic [2:0] vsew;
    logic [2:0] vlmul;
  } vtype_t;

  typedef enum logic [2:0] {
    Lmul1  = 3'b000,
    Lmul2  = 3'b001,
    Lmul4  = 3'b010,
    Lmul8  = 3'b011,
    LmulF8 = 3'b101,
    LmulF4 = 3'b110,
    LmulF2 = 3'b111
  } vlmul_e;

  typedef enum logic [1:0] {
    Ew8  = 2'd0,
    Ew16 = 2'd1,
    Ew32 = 2'd2,
    Ew64 = 2'd3
  } eew_e;

  // One vector operand (architectural)
  typedef struct packed {
    logic       valid;
    areg_t      base;
    eew_e       eew;
    logic [2:0] emul;     // vlmul encoding, fractional included
    logic       is_mask;  // EEW 1: one register, bit i is element i
  } vopnd_t;

  // --------------------------------------------------------------------------
  // Functional units and opcodes
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    FuNone  = 3'd0,
    FuAlu   = 3'd1,
    FuMul   = 3'd2,
    FuFpu   = 3'd3,
    FuPerm  = 3'd4,
    FuLoad  = 3'd5,
    FuStore = 3'd6
  } fu_e;

  typedef enum logic [1:0] {
    QueueInt    = 2'd0,
    QueueMulFp  = 2'd1,
    QueuePerm   = 2'd2,
    QueueLdSt   = 2'd3
  } queue_e;

  // Integer and fixed-point ALU. Widening .wv/.wx forms and extension
  // factors are told apart by the operand EEWs in the micro-op.
  typedef enum logic [OpW-1:0] {
    AluAdd,
    AluSub,
    AluRsub,
    AluAnd,
    AluOr,
    AluXor,
    AluSll,
    AluSrl,
    AluSra,
    AluMinu,
    AluMin,
    AluMaxu,
    AluMax,
    AluMseq,
    AluMsne,
    AluMsltu,
    AluMslt,
    AluMsleu,
    AluMsle,
    AluMsgtu,
    AluMsgt,
    AluAdc,
    AluMadc,
    AluSbc,
    AluMsbc,
    AluMerge,
    AluMv,
    AluMvWhole,
    AluWaddu,
    AluWadd,
    AluWsubu,
    AluWsub,
    AluZext,
    AluSext,
    AluNsrl,
    AluNsra,
    AluSaddu,
    AluSadd,
    AluSsubu,
    AluSsub,
    AluAaddu,
    AluAadd,
    AluAsubu,
    AluAsub,
    AluSsrl,
    AluSsra,
    AluNclipu,
    AluNclip
  } alu_op_e;

  typedef enum logic [OpW-1:0] {
    MulMul,
    MulMulh,
    MulMulhu,
    MulMulhsu,
    MulSmul,
    MulWmul,
    MulWmulu,
    MulWmulsu,
    MulMacc,
    MulNmsac,
    MulMadd,
    MulNmsub,
    MulWmaccu,
    MulWmacc,
    MulWmaccsu,
    MulWmaccus,
    MulDivu,
    MulDiv,
    MulRemu,
    MulRem
  } mul_op_e;

  typedef enum logic [OpW-1:0] {
    FpuAdd,
    FpuSub,
    FpuRsub,
    FpuMul,
    FpuMacc,
    FpuNmacc,
    FpuMsac,
    FpuNmsac,
    FpuMadd,
    FpuNmadd,
    FpuMsub,
    FpuNmsub,
    FpuWadd,
    FpuWsub,
    FpuWmul,
    FpuWmacc,
    FpuWnmacc,
    FpuWmsac,
    FpuWnmsac,
    FpuDiv,
    FpuRdiv,
    FpuSqrt,
    FpuMin,
    FpuMax,
    FpuSgnj,
    FpuSgnjn,
    FpuSgnjx,
    FpuMfeq,
    FpuMfne,
    FpuMflt,
    FpuMfle,
    FpuMfgt,
    FpuMfge,
    FpuClass,
    FpuMerge,
    FpuMv,
    FpuCvtXuF,
    FpuCvtXF,
    FpuCvtFXu,
    FpuCvtFX,
    FpuCvtRtzXuF,
    FpuCvtRtzXF,
    FpuWcvtXuF,
    FpuWcvtXF,
    FpuWcvtFXu,
    FpuWcvtFX,
    FpuWcvtFF,
    FpuWcvtRtzXuF,
    FpuWcvtRtzXF,
    FpuNcvtXuF,
    FpuNcvtXF,
    FpuNcvtFXu,
    FpuNcvtFX,
    FpuNcvtFF,
    FpuNcvtRodFF,
    FpuNcvtRtzXuF,
    FpuNcvtRtzXF,
    FpuRec7,
    FpuRsqrt7
  } fpu_op_e;

  typedef enum logic [OpW-1:0] {
    PermSlideup,
    PermSlidedown,
    PermSlide1up,
    PermSlide1down,
    PermFslide1up,
    PermFslide1down,
    PermRgather,
    PermRgatherei16,
    PermCompress,
    PermMvXS,
    PermMvSX,
    PermFmvFS,
    PermFmvSF,
    PermRedsum,
    PermRedand,
    PermRedor,
    PermRedxor,
    PermRedminu,
    PermRedmin,
    PermRedmaxu,
    PermRedmax,
    PermWredsumu,
    PermWredsum,
    PermFredusum,
    PermFredosum,
    PermFredmin,
    PermFredmax,
    PermFwredusum,
    PermFwredosum,
    PermMand,
    PermMnand,
    PermMandn,
    PermMxor,
    PermMor,
    PermMnor,
    PermMorn,
    PermMxnor,
    PermCpop,
    PermFirst,
    PermMsbf,
    PermMsif,
    PermMsof,
    PermIota,
    PermId
  } perm_op_e;

  // --------------------------------------------------------------------------
  // Memory access descriptors
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MopUnit      = 2'b00,
    MopIdxUnord  = 2'b01,
    MopStrided   = 2'b10,
    MopIdxOrd    = 2'b11
  } mop_e;

  typedef enum logic [1:0] {
    UnitNormal     = 2'd0,
    UnitWhole      = 2'd1,
    UnitMask       = 2'd2,
    UnitFaultFirst = 2'd3
  } unit_kind_e;

  // Data EEW is vd.eew (SEW for indexed forms). Index EEW is vs2.eew.
  typedef struct packed {
    mop_e       mop;
    unit_kind_e kind;
    logic [2:0] nf;         // fields minus one
    logic       stride_x0;  // strided form with rs2 = x0
  } mem_info_t;

  // --------------------------------------------------------------------------
  // Exceptions
  // --------------------------------------------------------------------------

  typedef enum logic [4:0] {
    CauseNone          = 5'd0,
    CauseIllegalInsn   = 5'd2,
    CauseLoadAccess    = 5'd5,
    CauseStoreAccess   = 5'd7,
    CauseLoadPageFault = 5'd13,
    CauseStorePageFault = 5'd15,
    CauseHwError       = 5'd19
  } exc_cause_e;

  // --------------------------------------------------------------------------
  // Micro-op (decoded, architectural registers)
  // --------------------------------------------------------------------------

  // vd_read is set when the old destination group is a source: accumulate
  // forms, store data, and every case where some element of the new group
  // is not overwritten with a defined value (undisturbed tail or mask
  // policy, vstart > 0, fractional groups with an undisturbed tail,
  // narrowing into a fraction, reductions, scalar moves into element 0,
  // vcompress). no_exec marks vl = 0 or vstart >= vl: nothing is allocated
  // or issued, and a scalar result is taken from the scalar field.
  typedef struct packed {
    fu_e        fu;
    op_t        op;
    logic       illegal;
    vopnd_t     vs1;
    vopnd_t     vs2;
    vopnd_t     vd;
    logic       vd_write;
    logic       vd_read;
    logic       masked;
    logic       use_scalar;
    xlen_t      scalar;
    xlen_t      scalar2;
    eew_e       sew;
    logic [2:0] lmul;
    logic       vta;
    logic       vma;
    vl_t        vl;
    elem_idx_t  vstart;
    logic [2:0] frm;
    logic [1:0] vxrm;
    logic       no_exec;
    logic       scalar_dest;
    mem_info_t  mem;
    tag_set_t   tags;
  } uop_t;

  // Renamed micro-op. For stores vd_old_preg names the data group.
  typedef struct packed {
    uop_t                       uop;
    rob_id_t                    rob_id;
    preg_t [MaxGroup-1:0]       vs1_preg;
    preg_t [MaxGroup-1:0]       vs2_preg;
    preg_t [MaxGroup-1:0]       vd_preg;
    preg_t [MaxGroup-1:0]       vd_old_preg;
    preg_t                      v0_preg;
  } ruop_t;

  // --------------------------------------------------------------------------
  // Operand streams (issue sequencers to ALU, MUL and FPU)
  // --------------------------------------------------------------------------

  // Per-instruction control, the same on every beat of one instruction
  typedef struct packed {
    rob_id_t              rob_id;
    fu_e                  fu;
    op_t                  op;
    eew_e                 sew;
    eew_e                 vs1_eew;
    eew_e                 vs2_eew;
    eew_e                 vd_eew;
    logic [2:0]           vs2_emul;
    logic [2:0]           vd_emul;
    logic                 vd_mask;
    logic                 vd_write;
    logic                 masked;
    logic                 vta;
    logic                 vma;
    vl_t                  vl;
    elem_idx_t            vstart;
    logic                 use_scalar;
    xlen_t                scalar;
    logic [2:0]           frm;
    logic [1:0]           vxrm;
    preg_t [MaxGroup-1:0] vd_preg;
  } exec_ctrl_t;

  // One element group per cycle. Element group g holds elements
  // [g*E, (g+1)*E) with E = 32 / (widest EEW in bytes among the sources
  // and the destination, mask operands excluded). Each operand field is
  // the 256-bit beat of that operand's group that contains element g*E
  // at the operand's EEW, so a narrower operand arrives as the whole beat
  // and the pipe selects the part by g. The vd field is the old
  // destination beat holding those elements (the mask destination beat
  // for compares). mask bit j belongs to element g*E + j. The sequencer
  // sends g = 0 .. G-1, where G is the larger of 2 * nregs(widest group)
  // and 2 * nregs(vd) * (widest EEW / vd EEW), so that the groups cover
  // every destination beat (a narrowing result with a fractional
  // destination needs more groups than its source has beats). Source beats past their group are not read and
  // arrive as zeros. Every destination beat is written exactly once per
  // instruction.
  typedef struct packed {
    exec_ctrl_t          ctrl;
    beat_idx_t           egrp;
    logic                first;
    logic                last;
    beat_t               vs1;
    lane_mask_t          vs1_poison;
    beat_t               vs2;
    lane_mask_t          vs2_poison;
    beat_t               vd;
    lane_mask_t          vd_poison;
    logic [MaxBeatElems-1:0] mask;
    logic                mask_poison;
  } opnd_beat_t;

  // Store data, one register beat of the data group per transfer
  typedef struct packed {
    rob_id_t    rob_id;
    beat_idx_t  beat;
    logic       last;
    beat_t      data;
    lane_mask_t poison;
  } store_beat_t;

  // --------------------------------------------------------------------------
  // VRF ports
  // --------------------------------------------------------------------------

  // Read ports: a request is granted in its own cycle, and the response
  // appears VrfReadLatency cycles after the grant.
  localparam int unsigned VrfRdAluA   = 0;
  localparam int unsigned VrfRdAluB   = 1;
  localparam int unsigned VrfRdAluC   = 2;
  localparam int unsigned VrfRdMulA   = 3;
  localparam int unsigned VrfRdMulB   = 4;
  localparam int unsigned VrfRdMulC   = 5;
  localparam int unsigned VrfRdFpuA   = 6;
  localparam int unsigned VrfRdFpuB   = 7;
  localparam int unsigned VrfRdFpuC   = 8;
  localparam int unsigned VrfRdStore  = 9;
  localparam int unsigned VrfRdPermA  = 10;
  localparam int unsigned VrfRdPermB  = 11;
  localparam int unsigned VrfRdAgu    = 12;
  localparam int unsigned VrfRdLoad   = 13;
  localparam int unsigned NumVrfReadPorts  = 14;
  localparam int unsigned NumIssueRdPorts  = 10;

  localparam int unsigned VrfWrAlu    = 0;
  localparam int unsigned VrfWrMul    = 1;
  localparam int unsigned VrfWrFpu    = 2;
  localparam int unsigned VrfWrPerm   = 3;
  localparam int unsigned VrfWrLoad   = 4;
  localparam int unsigned NumVrfWritePorts = 5;

  typedef struct packed {
    preg_t preg;
    logic  beat;
  } vrf_rd_req_t;

  typedef struct packed {
    beat_t      data;
    lane_mask_t poison;
  } vrf_rd_rsp_t;

  // last marks the final beat this port writes for the instruction
  typedef struct packed {
    preg_t      preg;
    logic       beat;
    beat_t      data;
    lane_mask_t poison;
    rob_id_t    rob_id;
    logic       last;
  } vrf_wr_req_t;

  // Write-back broadcast, one per bank per cycle
  typedef struct packed {
    logic    valid;
    preg_t   preg;
    logic    beat;
    rob_id_t rob_id;
    logic    last;
  } vrf_wb_t;

  // --------------------------------------------------------------------------
  // Completion, commit and flush
  // --------------------------------------------------------------------------

  localparam int unsigned StatusAlu   = 0;
  localparam int unsigned StatusMul   = 1;
  localparam int unsigned StatusFpu   = 2;
  localparam int unsigned StatusPerm  = 3;
  localparam int unsigned StatusLoad  = 4;
  localparam int unsigned StatusStore = 5;
  localparam int unsigned NumStatusPorts = 6;

  // One status event per instruction from the unit that executes it. An
  // instruction with vd_write completes when this event and its last VRF
  // write-back have both been seen.
  typedef struct packed {
    rob_id_t    rob_id;
    logic       exc;
    exc_cause_e cause;
    elem_idx_t  exc_elem;
    logic       vl_trim;
    vl_t        trim_vl;
    fflags_t    fflags;
    logic       vxsat;
    logic       scalar_valid;
    xlen_t      scalar;
  } status_t;

  typedef struct packed {
    logic                 complete;
    logic                 exc;
    exc_cause_e           cause;
    logic                 scalar_valid;
    xlen_t                scalar;
    logic                 vd_write;
    logic                 is_load;
    logic                 is_store;
    areg_t                vd_base;
    logic [3:0]           vd_nregs;
    preg_t [MaxGroup-1:0] vd_new;
    preg_t [MaxGroup-1:0] vd_old;
    tag_set_t             tags;
  } rob_alloc_t;

  // flush: younger instructions are discarded after this commit (trap,
  // hardware error or trimmed vl)
  typedef struct packed {
    logic                 valid;
    rob_id_t              rob_id;
    logic                 is_store;
    logic                 flush;
    areg_t                vd_base;
    logic [3:0]           vd_nregs;
    preg_t [MaxGroup-1:0] vd_new;
    preg_t [MaxGroup-1:0] vd_old;
  } commit_t;

  // Registered broadcast. all discards every uncommitted instruction,
  // otherwise rob_id and every younger instruction are discarded.
  typedef struct packed {
    logic    valid;
    logic    all;
    rob_id_t rob_id;
  } flush_t;

  // --------------------------------------------------------------------------
  // RAS events
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    RasVrfCe      = 4'd0,
    RasVrfUe      = 4'd1,
    RasLdbCe      = 4'd2,
    RasLdbUe      = 4'd3,
    RasStbCe      = 4'd4,
    RasStbUe      = 4'd5,
    RasRdTimeout  = 4'd6,
    RasWrTimeout  = 4'd7,
    RasWrErr      = 4'd8,
    RasLateRsp    = 4'd9,
    RasUnexpRsp   = 4'd10
  } ras_class_e;

  localparam int unsigned NumRasClasses  = 11;
  localparam int unsigned RasLocW        = 16;
  localparam int unsigned RasCountW      = 4;
  localparam int unsigned NumRasVrfPorts = NumBanks;
  localparam int unsigned NumRasMemPorts = 4;
  localparam int unsigned NumRasPorts    = NumRasVrfPorts + NumRasMemPorts;
  localparam int unsigned WdogLimitW     = 16;
  localparam int unsigned QuarCountW     = $clog2(NumReadIds + NumWriteIds + 1);

  // Errors of one class in one event, up to two buffer rows of four words
  typedef logic [RasCountW-1:0] ras_count_t;

  // cls and count name the logged class, and loc and addr belong to it. loc
  // is {preg, beat, lane} for the VRF, {row, lane} for the buffers and the
  // AXI ID for bus events. second_cls and second_count carry a different
  // class found in the same cycle (the corrected lanes of a beat that also
  // has an uncorrectable lane, for example), and second_count is zero when
  // there is none.
  typedef struct packed {
    logic               valid;
    ras_class_e         cls;
    ras_count_t         count;
    ras_class_e         second_cls;
    ras_count_t         second_count;
    logic [RasLocW-1:0] loc;
    logic [PaddrW-1:0]  addr;
  } ras_event_t;

  // --------------------------------------------------------------------------
  // Top-level port structs (defaults of the type parameters)
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] insn;
    xlen_t       rs1;
    xlen_t       rs2;
    vtype_t      vtype;
    vl_t         vl;
    elem_idx_t   vstart;
    logic [2:0]  frm;
    logic [1:0]  vxrm;
    tag_set_t    tags;
  } ncv_dispatch_req_t;

  typedef struct packed {
    rob_idx_t   rob_idx;
    logic       exc;
    exc_cause_e cause;
    elem_idx_t  vstart;
    logic       vl_trim;
    vl_t        vl;
    fflags_t    fflags;
    logic       vxsat;
    logic       hw_err;
    logic       scalar_valid;
    xlen_t      scalar;
  } ncv_cmpl_t;

  typedef enum logic [1:0] {
    Page4K = 2'd0,
    Page2M = 2'd1,
    Page1G = 2'd2
  } page_size_e;

  typedef enum logic [1:0] {
    MmuOk          = 2'd0,
    MmuPageFault   = 2'd1,
    MmuAccessFault = 2'd2
  } mmu_fault_e;

  typedef struct packed {
    logic [VpnW-1:0] vpn;
    logic            store;
    logic            slot;
  } ncv_mmu_req_t;

  typedef struct packed {
    logic            slot;
    logic [PpnW-1:0] ppn;
    page_size_e      size;
    logic            perm_r;
    logic            perm_w;
    mmu_fault_e      fault;
  } ncv_mmu_rsp_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [PaddrW-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
  } ncv_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } ncv_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } ncv_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } ncv_axi_r_t;

  typedef struct packed {
    ncv_axi_ax_t aw;
    logic        aw_valid;
    ncv_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    ncv_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } ncv_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       ar_ready;
    logic       w_ready;
    logic       b_valid;
    ncv_axi_b_t b;
    logic       r_valid;
    ncv_axi_r_t r;
  } ncv_axi_rsp_t;

  localparam logic [1:0] AxiRespOkay   = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr  = 2'b01;

  localparam int unsigned ApbAddrW = 12;

  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0]          pprot;
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [31:0]         pwdata;
    logic [3:0]          pstrb;
  } ncv_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } ncv_apb_rsp_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Registers in a group of the given vlmul encoding
  function automatic logic [3:0] emul_nregs(logic [2:0] emul);
    case (emul)
      3'b001:  return 4'd2;
      3'b010:  return 4'd4;
      3'b011:  return 4'd8;
      default: return 4'd1;
    endcase
  endfunction

  function automatic logic [3:0] eew_bytes(eew_e eew);
    return 4'd1 << eew;
  endfunction

  // a is older than b; both must be live in the ROB window
  function automatic logic rob_older(rob_id_t a, rob_id_t b);
    return (a[RobIdxW-1:0] < b[RobIdxW-1:0]) ^ (a[RobIdxW] != b[RobIdxW]);
  endfunction

  function automatic logic flush_hits(flush_t flush, rob_id_t id);
    return flush.valid && (flush.all || !rob_older(id, flush.rob_id));
  endfunction

  // Destination (or store data) registers an instruction allocates or
  // reads: nf + 1 fields of EMUL registers for memory forms
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] uop_vd_nregs(uop_t uop);
    logic [3:0] per_field;
    logic [6:0] total;
    per_field = emul_nregs(uop.vd.emul);
    if (uop.fu == FuLoad || uop.fu == FuStore) begin
      total = 7'(per_field) * (7'(uop.mem.nf) + 7'd1);
      return (total > 7'(MaxGroup)) ? 4'(MaxGroup) : total[3:0];
    end
    return per_field;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic queue_e fu_queue(fu_e fu);
    case (fu)
      FuMul, FuFpu:     return QueueMulFp;
      FuPerm:           return QueuePerm;
      FuLoad, FuStore:  return QueueLdSt;
      default:          return QueueInt;
    endcase
  endfunction

endpackage
