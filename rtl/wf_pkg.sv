// Widths, opcodes, flits and unit-to-unit records shared by every module of the slice.
package wf_pkg;

  import wf_cfg_pkg::*;

  // ADDRESSES
  localparam int unsigned PaW = 48;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned LineW = PaW - LineOffsetW;
  localparam int unsigned SliceW = 5;
  localparam int unsigned LocalW = LineW - SliceW;
  localparam int unsigned SetW = $clog2(SfSets);
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned RowsPerBank = SfSets / NumBanks;
  localparam int unsigned RowW = SetW - BankW;
  localparam int unsigned TagW = LocalW - SetW;
  localparam int unsigned WayW = $clog2(SfWays);

  typedef logic [LineW-1:0] line_addr_t;  // PA[47:6]
  typedef logic [LocalW-1:0] local_addr_t;  // line address without the slice bits
  typedef logic [SliceW-1:0] slice_id_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [SfWays-1:0] way_mask_t;

  // AGENTS, TRACKERS AND HOME TAGS
  localparam int unsigned AgentW = $clog2(NumAgents);
  localparam int unsigned TxnW = 8;
  localparam int unsigned TrkW = $clog2(NumTrk);
  localparam int unsigned NumGenTrk = NumTrk - NumHoffTrk - NumBinvTrk - NumRcvTrk;
  localparam int unsigned HoffTrkBase = NumGenTrk;
  localparam int unsigned BinvTrkBase = HoffTrkBase + NumHoffTrk;
  localparam int unsigned RcvTrkBase = BinvTrkBase + NumBinvTrk;
  localparam int unsigned NumHomeIdx = NumTrk + NumCw;  // trackers first, then completion-wait entries
  localparam int unsigned HomeIdxW = $clog2(NumHomeIdx);
  localparam int unsigned EpochW = 2;
  localparam int unsigned CwW = $clog2(NumCw);

  typedef logic [AgentW-1:0] agent_t;
  typedef logic [NumAgents-1:0] agent_mask_t;
  typedef logic [TxnW-1:0] txn_t;
  typedef logic [TrkW-1:0] trk_t;
  typedef logic [NumTrk-1:0] trk_mask_t;
  typedef logic [HomeIdxW-1:0] home_idx_t;
  typedef logic [EpochW-1:0] epoch_t;

  typedef struct packed {
    home_idx_t idx;
    epoch_t    epoch;
  } home_tag_t;

  // DATA
  localparam int unsigned DataW = 256;
  typedef logic [DataW-1:0] data_t;

  // REQUEST CHANNEL
  typedef enum logic [2:0] {
    REQ_GETS = 3'd0,
    REQ_GETX = 3'd1,
    REQ_UPG  = 3'd2,
    REQ_PUTX = 3'd3,
    REQ_RCV  = 3'd4   // recovery tracker only, never taken from the REQ channel
  } req_op_e;  // 4 to 7 on the REQ channel are reserved and completed with an error

  typedef enum logic {
    CLASS_READ = 1'b0,
    CLASS_WB   = 1'b1
  } req_class_e;

  localparam int unsigned NumReqClasses = 2;

  typedef struct packed {
    req_op_e    op;
    agent_t     src;
    txn_t       txn;
    line_addr_t addr;
  } req_flit_t;

  // SNOOP CHANNEL
  typedef enum logic [2:0] {
    SNP_FWD_S = 3'd0,
    SNP_FWD_X = 3'd1,
    SNP_INV   = 3'd2,
    SNP_BINV  = 3'd3,
    SNP_QUERY = 3'd4
  } snp_op_e;

  typedef struct packed {
    snp_op_e     op;
    agent_mask_t dest;
    agent_t      req_agent;
    txn_t        req_txn;
    home_tag_t   htag;
    line_addr_t  addr;
  } snp_flit_t;

  // RESPONSES FROM AGENTS
  typedef enum logic [3:0] {
    RSP_ACK       = 4'd0,  // INV done, or BINV of a clean or absent copy
    RSP_FWDED     = 4'd1,  // forward target sent its data to the requester
    RSP_NODATA    = 4'd2,  // forward target had no data
    RSP_BINV_DATA = 4'd3,  // BINV of a dirty copy, two DAT-in beats follow
    RSP_QRY_I     = 4'd4,
    RSP_QRY_S     = 4'd5,
    RSP_QRY_E     = 4'd6,
    RSP_QRY_O     = 4'd7,
    RSP_QRY_M     = 4'd8,
    RSP_COMP_ACK  = 4'd9
  } rsp_in_op_e;

  localparam int unsigned RspInLanes = 2;

  typedef struct packed {
    rsp_in_op_e op;
    agent_t     src;
    home_tag_t  htag;
  } rsp_in_flit_t;

  // RESPONSES TO AGENTS
  typedef enum logic [1:0] {
    GRANT_I = 2'd0,
    GRANT_S = 2'd1,
    GRANT_E = 2'd2,
    GRANT_M = 2'd3
  } grant_e;

  typedef enum logic [2:0] {
    RSPO_COMP     = 3'd0,
    RSPO_COMP_UPG = 3'd1,
    RSPO_WB_GO    = 3'd2,
    RSPO_WB_STALE = 3'd3,
    RSPO_WB_ERR   = 3'd4
  } rsp_out_op_e;

  typedef struct packed {
    rsp_out_op_e op;
    agent_t      dest;
    txn_t        txn;
    home_tag_t   htag;
    grant_e      grant;
  } rsp_out_flit_t;

  // DATA FROM AGENTS
  typedef struct packed {
    agent_t    src;
    home_tag_t htag;
    logic      beat;
    logic      poison;
    logic      data_valid;  // low for a clean line, which is not written to memory
    data_t     data;
  } dat_in_flit_t;

  // DATA TO AGENTS
  typedef struct packed {
    agent_t    dest;
    txn_t      txn;
    home_tag_t htag;
    logic      beat;
    grant_e    grant;
    logic      poison;
    logic      error;
    data_t     data;
  } dat_out_flit_t;

  // AXI
  localparam int unsigned AxiIdW = TrkW;
  localparam int unsigned AxiAddrW = PaW;
  localparam logic [7:0] AxiLen = 8'd1;
  localparam logic [2:0] AxiSize = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // FILTER ENTRY
  typedef enum logic [1:0] {
    SF_S       = 2'd0,
    SF_EM      = 2'd1,
    SF_O       = 2'd2,
    SF_UNKNOWN = 2'd3
  } sf_state_e;

  // Large build: bit 28 selects the coarse vector; otherwise four pointers of {valid, agent}.
  localparam int unsigned NumSharerPtrs = 4;
  localparam int unsigned CoarseW = 16;
  localparam int unsigned SharerW = LargeBuild ? 1 + NumSharerPtrs * (1 + AgentW) : NumAgents;
  typedef logic [SharerW-1:0] sharer_t;

  typedef struct packed {
    logic valid;
    logic lost;
    tag_t tag;
  } sf_tag_word_t;

  typedef struct packed {
    sf_state_e state;
    agent_t    owner;
    sharer_t   sharers;
  } sf_state_word_t;

  // The parity word XORs every way's tag word, so one unreadable tag word can be rebuilt, and
  // counts the lines of the set that may have holders but no tag.
  localparam int unsigned LostCountW = 4;
  typedef logic [LostCountW-1:0] lost_count_t;
  localparam lost_count_t LostCountMax = '1;  // sticky

  typedef struct packed {
    lost_count_t  lost_count;
    sf_tag_word_t tag_xor;
  } sf_parity_word_t;

  localparam int unsigned TagWordW = $bits(sf_tag_word_t);
  localparam int unsigned StateWordW = $bits(sf_state_word_t);
  localparam int unsigned ParityWordW = $bits(sf_parity_word_t);

  function automatic int unsigned secded_check_bits(int unsigned data_bits);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned TagCheckW = secded_check_bits(TagWordW);
  localparam int unsigned StateCheckW = secded_check_bits(StateWordW);
  localparam int unsigned ParityCheckW = secded_check_bits(ParityWordW);

  // PIPELINE OPS
  typedef enum logic [2:0] {
    OP_REQ     = 3'd0,  // lookup for a request, first pass or replay
    OP_REBUILD = 3'd1,  // replay of a recovered request with its rebuilt holders
    OP_SCRUB   = 3'd2,
    OP_DEBUG   = 3'd3
  } sf_op_kind_e;

  typedef struct packed {
    sf_op_kind_e kind;
    trk_t        trk;
    req_op_e     op;
    agent_t      agent;
    txn_t        txn;
    local_addr_t addr;
    agent_mask_t rebuild_holders;  // OP_REBUILD: every agent that answered S, E, O or M
    logic        rebuild_owner_valid;
    agent_t      rebuild_owner;
    logic        rebuild_owner_dirty;  // the owner answered M or O
  } sf_op_t;

  typedef enum logic [2:0] {
    RES_DONE         = 3'd0,  // entry written, actions valid
    RES_WAIT_SET     = 3'd1,  // no eligible way, replay on a retirement in this set
    RES_WAIT_BINV    = 3'd2,  // no back-invalidation tracker, replay when one frees
    RES_WAIT_VICTIM  = 3'd3,  // line taken as a victim, replay when that BINV tracker retires
    RES_NEED_RECOVER = 3'd4   // hit an UNKNOWN way or missed in a set with a LOST way
  } sf_outcome_e;

  typedef enum logic [2:0] {
    CPL_DAT      = 3'd0,  // memory data once the read and every ack are in
    CPL_FWD      = 3'd1,  // COMP once the owner forwarded and every ack is in, else memory data
    CPL_COMP_UPG = 3'd2,
    CPL_WB_GO    = 3'd3,
    CPL_WB_STALE = 3'd4,
    CPL_NONE     = 3'd5   // scrub and debug ops
  } cpl_kind_e;

  typedef struct packed {
    sf_op_kind_e kind;
    trk_t        trk;
    sf_outcome_e outcome;
    req_op_e     op;
    agent_t      agent;
    txn_t        txn;
    local_addr_t addr;
    set_t        set;
    way_t        way;
    logic        way_valid;
    // protocol actions for the requesting tracker
    logic        fwd_valid;
    snp_op_e     fwd_op;  // SNP_FWD_S or SNP_FWD_X
    agent_t      fwd_agent;
    agent_mask_t inv_mask;
    logic        mem_read;
    cpl_kind_e   cpl;
    grant_e      grant;
    // back-invalidation of the victim
    logic        binv_valid;
    trk_t        binv_trk;
    local_addr_t binv_addr;
    agent_mask_t binv_mask;
    logic        binv_owner_valid;  // an owner may return dirty data
    agent_t      binv_owner;
    logic        binv_poison;  // the victim's owner has failed, its line is written poisoned
    // failed owner
    logic        poison;  // the forward owner has failed, memory data goes out poisoned
    // victim race
    trk_t        wait_trk;  // RES_WAIT_VICTIM: the BINV tracker to wait for
  } sf_result_t;

  // Debug read of one decoded entry through the pipeline.
  typedef struct packed {
    logic           tag_valid;
    logic           tag_lost;
    tag_t           tag;
    sf_state_word_t state;
    logic           uncorrectable;
    lost_count_t    lost_count;  // of the set
  } sf_debug_entry_t;

  // ECC WORDS
  typedef enum logic [1:0] {
    ECC_WORD_TAG    = 2'd0,
    ECC_WORD_STATE  = 2'd1,
    ECC_WORD_PARITY = 2'd2,
    ECC_WORD_PAIR   = 2'd3   // injection only: the tag words of way w and way w^1
  } ecc_word_e;


  // TRACKER ALLOCATION FROM INGRESS
  typedef enum logic [1:0] {
    ALLOC_NEW     = 2'd0,  // line was free, the op is in the ingress op register
    ALLOC_HANDOFF = 2'd1,  // waiter that already holds its line, set and way
    ALLOC_ERROR   = 2'd2,  // misrouted or reserved request, completed without the filter
    ALLOC_RCV     = 2'd3   // recovery tracker for a line posted by the filter or the scrubber
  } alloc_kind_e;

  // DAT-OUT JOB FROM A TRACKER
  typedef struct packed {
    agent_t    dest;
    txn_t      txn;
    home_tag_t htag;
    grant_e    grant;
    logic      error;
    logic      poison;   // force poison on both beats
    logic      no_data;  // send zero data without reading the read buffer
  } dout_job_t;

  // ERROR EVENTS TO THE RAS UNIT
  typedef enum logic [3:0] {
    ERR_SF_CE       = 4'd0,  // corrected filter ECC error
    ERR_SF_UE       = 4'd1,  // uncorrectable filter ECC error
    ERR_REQ         = 4'd2,  // misrouted request, reserved opcode or failed requester
    ERR_RSP_DROP    = 4'd3,  // stale, unknown or unexpected response
    ERR_TIMEOUT     = 4'd4,  // snoop or writeback-data timeout, agent declared failed
    ERR_AXI_RD      = 4'd5,
    ERR_AXI_WR      = 4'd6,
    ERR_DAT_DROP    = 4'd7,  // DAT-in beat for a stale or unknown home tag
    ERR_DAT_POISON  = 4'd8   // poisoned writeback data received
  } err_class_e;

  localparam int unsigned NumErrClasses = 9;

  typedef struct packed {
    err_class_e cls;
    ecc_word_e  word;
    set_t       set;
    way_t       way;
    logic [7:0] syndrome;
    line_addr_t addr;
    agent_t     agent;
    home_idx_t  idx;
  } err_evt_t;

  // ADDRESS HELPERS
  function automatic slice_id_t line_slice(line_addr_t addr);
    return addr[SliceW-1:0];
  endfunction

  function automatic local_addr_t line_local(line_addr_t addr);
    return addr[LineW-1:SliceW];
  endfunction

  function automatic line_addr_t local_line(local_addr_t addr, slice_id_t slice);
    return {addr, slice};
  endfunction

  function automatic set_t local_set(local_addr_t addr);
    return addr[SetW-1:0];
  endfunction

  function automatic tag_t local_tag(local_addr_t addr);
    return addr[LocalW-1:SetW];
  endfunction

  function automatic logic [BankW-1:0] set_bank(set_t set);
    return set[BankW-1:0];
  endfunction

  function automatic logic [RowW-1:0] set_row(set_t set);
    return set[SetW-1:BankW];
  endfunction

endpackage
