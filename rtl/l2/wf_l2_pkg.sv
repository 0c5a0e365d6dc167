// Sizes, core port, forwarded data and unit-to-unit records of the private L2.
package wf_l2_pkg;

  import wf_cfg_pkg::*;
  import wf_pkg::*;

  // ARRAY
  localparam int unsigned L2Ways = 16;
  localparam int unsigned L2WayW = 4;
  localparam int unsigned L2Sets = 1024;
  localparam int unsigned L2SetW = 10;
  localparam int unsigned L2Banks = 4;
  localparam int unsigned L2BankW = 2;
  localparam int unsigned L2RowsPerBank = L2Sets / L2Banks;
  localparam int unsigned L2RowW = L2SetW - L2BankW;
  localparam int unsigned L2TagW = LineW - L2SetW;  // PA[47:16]
  localparam int unsigned PlruW = L2Ways - 1;

  typedef logic [L2SetW-1:0] l2_set_t;
  typedef logic [L2TagW-1:0] l2_tag_t;
  typedef logic [L2WayW-1:0] l2_way_t;
  typedef logic [L2Ways-1:0] l2_way_mask_t;
  typedef logic [L2BankW-1:0] l2_bank_t;
  typedef logic [L2RowW-1:0] l2_row_t;

  // DATA WORDS
  localparam int unsigned EccWordW = 64;
  localparam int unsigned EccWordsPerBeat = DataW / EccWordW;
  localparam int unsigned EccWordCheckW = 8;
  localparam int unsigned BeatCheckW = EccWordsPerBeat * EccWordCheckW;
  localparam int unsigned StrobeW = DataW / 8;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned ArrayBeats = L2Sets * L2Ways * BeatsPerLine;

  typedef logic [StrobeW-1:0] strobe_t;
  typedef logic [BeatCheckW-1:0] beat_check_t;

  // UNITS
  localparam int unsigned NumMshr = 16;
  localparam int unsigned MshrW = 4;
  localparam int unsigned MshrGenW = 3;
  localparam int unsigned NumWb = 8;
  localparam int unsigned WbW = 3;
  localparam int unsigned NumCoreReq = 32;
  localparam int unsigned CoreIdW = 5;
  localparam int unsigned SnpQueueDepth = 8;
  localparam int unsigned SnpSlotW = 3;
  localparam int unsigned CreditW = 8;  // fabric credit counters, at most 255

  typedef logic [MshrW-1:0] mshr_t;
  typedef logic [NumMshr-1:0] mshr_mask_t;
  typedef logic [MshrGenW-1:0] mshr_gen_t;
  typedef logic [WbW-1:0] wb_t;
  typedef logic [NumWb-1:0] wb_mask_t;
  typedef logic [CoreIdW-1:0] core_id_t;
  typedef logic [NumCoreReq-1:0] core_mask_t;
  typedef logic [SnpSlotW-1:0] snp_slot_t;

  // LINE STATE
  typedef enum logic [2:0] {
    L2_I = 3'd0,
    L2_S = 3'd1,
    L2_E = 3'd2,
    L2_O = 3'd3,
    L2_M = 3'd4
  } l2_state_e;

  // One word per way in the tag RAM, each with its own SECDED code.
  typedef struct packed {
    l2_state_e state;
    logic      poison;
    l2_tag_t   tag;
  } l2_tag_word_t;

  localparam int unsigned L2TagWordW = $bits(l2_tag_word_t);
  localparam int unsigned L2TagCheckW = secded_check_bits(L2TagWordW);
  localparam int unsigned L2TagCodeW = L2TagWordW + L2TagCheckW;
  localparam int unsigned L2TagRowW = L2Ways * L2TagCodeW;

  // TRANSACTION IDS
  // txn[7] picks the entry kind. An MSHR id carries the entry and its generation, a writeback
  // id the entry alone, because the home answers every PUTX exactly once.
  typedef enum logic {
    TXN_MSHR = 1'b0,
    TXN_WB   = 1'b1
  } txn_kind_e;

  typedef struct packed {
    txn_kind_e kind;
    mshr_t     mshr;
    mshr_gen_t gen;
  } mshr_txn_t;

  typedef struct packed {
    txn_kind_e           kind;
    logic [TxnW-WbW-2:0] zero;
    wb_t                 wb;
  } wb_txn_t;

  // CORE PORT
  typedef enum logic {
    CORE_LOAD  = 1'b0,
    CORE_STORE = 1'b1
  } core_op_e;

  localparam int unsigned HalfAddrW = PaW - 5;
  typedef logic [HalfAddrW-1:0] half_addr_t;  // PA[47:5], one 32-byte half of a line

  typedef struct packed {
    core_id_t   id;
    core_op_e   op;
    half_addr_t addr;
    data_t      data;
    strobe_t    strobe;
  } core_req_t;

  typedef struct packed {
    core_id_t id;
    logic     error;
    data_t    data;
  } core_rsp_t;

  // FORWARDED DATA
  // An owner's data goes straight to the requester with the requester's transaction id and the
  // line address, because the requester cannot match it by home tag.
  typedef enum logic {
    DAT_HOME = 1'b0,
    DAT_FWD  = 1'b1
  } dat_kind_e;

  typedef struct packed {
    agent_t     src;
    agent_t     dest;
    txn_t       txn;
    line_addr_t addr;
    logic       beat;
    grant_e     grant;
    logic       poison;
    data_t      data;
  } fwd_dat_flit_t;

  localparam int unsigned FwdDatW = $bits(fwd_dat_flit_t);
  localparam int unsigned L2DatOutBodyW = (FwdDatW > $bits(
      dat_in_flit_t
  )) ? FwdDatW : $bits(
      dat_in_flit_t
  );
  localparam int unsigned L2DatInBodyW = (FwdDatW > $bits(
      dat_out_flit_t
  )) ? FwdDatW : $bits(
      dat_out_flit_t
  );

  // A home beat sits in the low bits of the body, zero-extended.
  typedef struct packed {
    dat_kind_e                kind;
    logic [L2DatOutBodyW-1:0] body;
  } l2_dat_out_t;

  typedef struct packed {
    dat_kind_e               kind;
    logic [L2DatInBodyW-1:0] body;
  } l2_dat_in_t;

  // TAG PIPELINE OPS
  typedef enum logic [2:0] {
    POP_FILL   = 3'd0,  // install of a complete fill
    POP_SNOOP  = 3'd1,
    POP_POISON = 3'd2,  // sets the poison bit of a line whose data word was uncorrectable
    POP_CORE   = 3'd3   // first pass or replay of a core request
  } pop_kind_e;

  typedef struct packed {
    core_id_t   id;
    core_op_e   op;
    half_addr_t addr;
  } core_issue_t;

  typedef struct packed {
    snp_slot_t  slot;
    snp_op_e    op;
    agent_t     req_agent;
    txn_t       req_txn;
    home_tag_t  htag;
    line_addr_t addr;
  } snp_issue_t;

  typedef struct packed {
    mshr_t      mshr;
    line_addr_t addr;
    l2_way_t    way;
    l2_state_e  state;   // state installed: from the grant, M when a STORE was performed
    logic       poison;  // the line arrived poisoned
    logic       upg;     // COMP_UPG: state M into the way that holds the line, no data
  } fill_issue_t;

  typedef struct packed {
    line_addr_t addr;
    l2_way_t    way;
  } poison_issue_t;

  // Outcome of a core op at the decision stage.
  typedef enum logic [2:0] {
    CRES_HIT       = 3'd0,  // performed by the data path, which answers the core
    CRES_PARK_MSHR = 3'd1,  // waits on the fill of mshr (a new miss or one already outstanding)
    CRES_PARK_WB   = 3'd2,  // waits until writeback entry wb is freed
    CRES_PARK_RES  = 3'd3,  // waits for a free MSHR, generation, way or writeback entry
    CRES_RETRY     = 3'd4,  // replayed as soon as possible (victim copy under way)
    CRES_ERROR     = 3'd5   // answered with an error (fail-stop)
  } core_outcome_e;

  typedef struct packed {
    core_id_t      id;
    core_outcome_e outcome;
    mshr_t         mshr;
    wb_t           wb;
  } core_res_t;

  // Outcome of a snoop at the decision stage, with the answer the snoop unit sends.
  typedef struct packed {
    snp_slot_t  slot;
    logic       retry;   // the line's writeback entry is still being copied, issue again
    logic       drop;    // unexpected snoop: no answer, logged by the snoop unit
    rsp_in_op_e answer;
  } snp_res_t;

  typedef struct packed {
    mshr_t      mshr;
    mshr_gen_t  gen;
    line_addr_t addr;
    l2_way_t    way;
    req_op_e    op;    // GETS, GETX or UPG
  } mshr_alloc_t;

  typedef struct packed {
    wb_t        wb;
    line_addr_t addr;
    l2_state_e  state;   // M or O
    logic       poison;
  } wb_alloc_t;

  typedef struct packed {
    wb_t       wb;
    l2_state_e state;  // state after the snoop
  } wb_update_t;

  // DATA OPS
  // Data ops leave the tag pipeline in pipeline order and run in that order per bank.
  typedef enum logic [2:0] {
    DOP_LOAD   = 3'd0,  // one beat to the core
    DOP_STORE  = 3'd1,  // read-modify-write of one beat with the core table's store data
    DOP_FWD    = 3'd2,  // two beats to a requester
    DOP_BINV   = 3'd3,  // two beats to the home (data_valid 1)
    DOP_VICTIM = 3'd4,  // two beats into a writeback entry
    DOP_FILL   = 3'd5   // two beats from an MSHR's fill buffer into the array
  } dop_kind_e;

  // DOP_FWD and DOP_BINV read the array, or the writeback entry wb when from_wb is set.

  typedef struct packed {
    dop_kind_e  kind;
    l2_set_t    set;
    l2_way_t    way;
    logic       half;     // DOP_LOAD, DOP_STORE
    core_id_t   id;       // DOP_LOAD, DOP_STORE
    mshr_t      mshr;     // DOP_FILL
    wb_t        wb;       // DOP_VICTIM, and DOP_FWD or DOP_BINV from a writeback entry
    logic       from_wb;
    logic       poison;   // the line's poison bit
    // DOP_FWD: requester, and DOP_BINV: home tag
    agent_t     dest;
    txn_t       txn;
    grant_e     grant;
    home_tag_t  htag;
    line_addr_t addr;
  } dop_t;

  // Fill-buffer ops of the core requests that a fill performs before its install.
  typedef struct packed {
    core_id_t id;
    core_op_e op;
    mshr_t    mshr;
    logic     half;
  } fbop_t;

  // Both beats of a writeback entry to the home after WB_GO.
  typedef struct packed {
    wb_t        wb;
    logic       data_valid;  // 0 for a clean line, which memory does not write
    logic       poison;
    home_tag_t  htag;
    line_addr_t addr;
  } wbgo_send_t;

  // ERRORS
  typedef enum logic [3:0] {
    L2ERR_TAG_CE    = 4'd0,
    L2ERR_TAG_UE    = 4'd1,  // fatal, starts fail-stop
    L2ERR_DATA_CE   = 4'd2,
    L2ERR_DATA_UE   = 4'd3,  // the line is poisoned
    L2ERR_POISON_IN = 4'd4,  // poisoned data received from the home or an owner
    L2ERR_DAT_ERR   = 4'd5,  // DAT with error from the home
    L2ERR_WB_ERR    = 4'd6,  // fatal
    L2ERR_PROTOCOL  = 4'd7   // a flit that no state expects, dropped
  } l2_err_class_e;

  localparam int unsigned NumL2ErrClasses = 8;

  typedef enum logic [1:0] {
    L2ARR_TAG  = 2'd0,
    L2ARR_DATA = 2'd1,
    L2ARR_NONE = 2'd2
  } l2_array_e;

  typedef struct packed {
    l2_err_class_e cls;
    l2_array_e     array;
    l2_set_t       set;
    l2_way_t       way;
    logic [2:0]    word;      // data: beat and 64-bit word
    logic [7:0]    syndrome;
    line_addr_t    addr;
    txn_t          txn;
  } l2_err_evt_t;

  // Error injection into the next write of one array.
  typedef struct packed {
    logic       arm;      // held until the next write of the array takes it
    logic       two_bit;
    logic [8:0] bit_pos;  // first flipped bit of the code word; the second is the next one
  } l2_inject_t;

  // ANSWER TABLE
  // The answer to a snoop from a stable state, and the state it leaves.
  typedef struct packed {
    rsp_in_op_e answer;
    l2_state_e  next_state;
    logic       send_fwd;    // two beats to the requester
    logic       send_binv;   // two beats to the home
    logic       unexpected;  // INV to an E or M line: logged, dropped, not answered
  } snoop_action_t;

  function automatic snoop_action_t snoop_action(snp_op_e op, l2_state_e state);
    snoop_action_t act;
    act.answer = RSP_NODATA;
    act.next_state = state;
    act.send_fwd = 1'b0;
    act.send_binv = 1'b0;
    act.unexpected = 1'b0;
    unique case (op)
      SNP_FWD_S: begin
        if (state inside {L2_M, L2_O, L2_E}) begin
          act.answer = RSP_FWDED;
          act.send_fwd = 1'b1;
          act.next_state = (state == L2_E) ? L2_S : L2_O;
        end
      end
      SNP_FWD_X: begin
        act.next_state = L2_I;
        if (state inside {L2_M, L2_O, L2_E}) begin
          act.answer   = RSP_FWDED;
          act.send_fwd = 1'b1;
        end
      end
      SNP_INV: begin
        act.answer = RSP_ACK;
        act.next_state = L2_I;
        if (state inside {L2_M, L2_E}) begin
          act.unexpected = 1'b1;
          act.next_state = state;
        end
      end
      SNP_BINV: begin
        act.answer = (state inside {L2_M, L2_O}) ? RSP_BINV_DATA : RSP_ACK;
        act.send_binv = state inside {L2_M, L2_O};
        act.next_state = L2_I;
      end
      default: begin  // SNP_QUERY
        unique case (state)
          L2_M: act.answer = RSP_QRY_M;
          L2_O: act.answer = RSP_QRY_O;
          L2_E: act.answer = RSP_QRY_E;
          L2_S: act.answer = RSP_QRY_S;
          default: act.answer = RSP_QRY_I;
        endcase
      end
    endcase
    return act;
  endfunction

  // ADDRESS HELPERS
  function automatic l2_set_t line_set(line_addr_t addr);
    return addr[L2SetW-1:0];
  endfunction

  function automatic l2_tag_t line_tag(line_addr_t addr);
    return addr[LineW-1:L2SetW];
  endfunction

  function automatic l2_bank_t l2_set_bank(l2_set_t set);
    return set[L2BankW-1:0];
  endfunction

  function automatic l2_row_t l2_set_row(l2_set_t set);
    return set[L2SetW-1:L2BankW];
  endfunction

  function automatic line_addr_t half_line(half_addr_t addr);
    return addr[HalfAddrW-1:1];
  endfunction

endpackage
