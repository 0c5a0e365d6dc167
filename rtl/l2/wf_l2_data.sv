// Data array and data path of the L2.
`include "wf_assert.svh"

module wf_l2_data
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input agent_t agent_id_i,
    output logic poison_issue_valid_o,
    input logic poison_issue_ready_i,
    output poison_issue_t poison_issue_o,
    input logic dop_valid_i,
    input dop_t dop_i,
    output logic [L2Banks-1:0] bank_ready_o,
    output logic wb_copy_done_valid_o,
    output wb_t wb_copy_done_o,
    output logic wb_read_done_valid_o,
    output wb_t wb_read_done_o,
    input logic wbgo_valid_i,
    output logic wbgo_ready_o,
    input wbgo_send_t wbgo_i,
    input logic fbop_valid_i,
    output logic fbop_ready_o,
    input fbop_t fbop_i,
    input logic fb_wr_valid_i,
    input mshr_t fb_wr_mshr_i,
    input logic fb_wr_beat_i,
    input logic fb_wr_poison_i,
    input data_t fb_wr_data_i,
    output logic fb_free_valid_o,
    output mshr_t fb_free_o,
    output logic sd_rd_en_o,
    output core_id_t sd_rd_id_o,
    input data_t sd_rd_data_i,
    input strobe_t sd_rd_strobe_i,
    output logic dp_rsp_valid_o,
    output core_rsp_t dp_rsp_o,
    output logic dat_out_valid_o,
    output l2_dat_out_t dat_out_o,
    output slice_id_t dat_out_slice_o,
    input logic dat_out_crd_i,
    output logic data_err_valid_o,
    output l2_err_evt_t data_err_o,
    input l2_inject_t inject_data_i,
    output logic inject_data_taken_o
);

  localparam int unsigned BankQueueDepth = 6;
  localparam int unsigned PoisonDepth = 4;
  localparam int unsigned BankAddrW = L2RowW + L2WayW + 1;
  localparam int unsigned FbBeats = NumMshr * BeatsPerLine;
  localparam int unsigned FbAddrW = MshrW + 1;
  localparam int unsigned WbBeats = NumWb * BeatsPerLine;
  localparam int unsigned WbAddrW = WbW + 1;
  localparam int unsigned BeatCodeW = DataW + BeatCheckW;
  localparam int unsigned NumSources = L2Banks + 2;
  localparam int unsigned SourceW = $clog2(NumSources);
  localparam int unsigned SrcFbop = L2Banks;
  localparam int unsigned SrcWbgo = L2Banks + 1;
  localparam int unsigned NumDatClasses = 3;
  localparam int unsigned ClassFwd = 0;
  localparam int unsigned ClassBinv = 1;
  localparam int unsigned ClassWb = 2;

  // ACCESSES
  // Every data op, fill-buffer op and WB_GO is carried out as one access per beat. One access
  // starts per cycle over the whole data path: S0 reads its RAM, S1 decodes and merges, S2
  // writes the result.
  typedef enum logic [3:0] {
    ACC_LOAD     = 4'd0,
    ACC_STORE    = 4'd1,
    ACC_FWD      = 4'd2,
    ACC_BINV     = 4'd3,
    ACC_VICTIM   = 4'd4,
    ACC_FILL     = 4'd5,
    ACC_FB_LOAD  = 4'd6,
    ACC_FB_STORE = 4'd7,
    ACC_WBGO     = 4'd8
  } access_e;

  typedef struct packed {
    access_e    kind;
    logic       from_wb;
    l2_set_t    set;
    l2_way_t    way;
    logic       beat;
    core_id_t   id;
    mshr_t      mshr;
    wb_t        wb;
    logic       poison;
    logic       data_valid;
    agent_t     dest;
    txn_t       txn;
    grant_e     grant;
    home_tag_t  htag;
    line_addr_t addr;
  } access_t;

  function automatic logic reads_array(access_e kind, logic from_wb);
    return (kind inside {ACC_LOAD, ACC_STORE, ACC_VICTIM}) ||
        ((kind inside {ACC_FWD, ACC_BINV}) && !from_wb);
  endfunction

  function automatic logic reads_fb(access_e kind);
    return kind inside {ACC_FILL, ACC_FB_LOAD, ACC_FB_STORE};
  endfunction

  function automatic logic reads_wb(access_e kind, logic from_wb);
    return (kind == ACC_WBGO) || ((kind inside {ACC_FWD, ACC_BINV}) && from_wb);
  endfunction

  function automatic logic writes_array(access_e kind);
    return kind inside {ACC_STORE, ACC_FILL};
  endfunction

  typedef struct packed {
    access_e kind;
    l2_set_t set;
    l2_way_t way;
    logic    beat;
    mshr_t   mshr;
    wb_t     wb;
  } write_t;

  // A victim has already left its way, so its error poisons only the writeback beats.
  function automatic logic may_poison(access_e kind, logic from_wb, logic poison);
    return reads_array(kind, from_wb) && (kind != ACC_VICTIM) && !poison;
  endfunction

  function automatic logic [NumDatClasses-1:0] dat_class(access_e kind);
    logic [NumDatClasses-1:0] cls;
    cls = '0;
    cls[ClassFwd] = (kind == ACC_FWD);
    cls[ClassBinv] = (kind == ACC_BINV);
    cls[ClassWb] = (kind == ACC_WBGO);
    return cls;
  endfunction

  // The beat comes from the bank, which picks the half of a LOAD or STORE.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic access_t dop_access(dop_t dop, logic beat);
    access_t acc;
    unique case (dop.kind)
      DOP_LOAD:   acc.kind = ACC_LOAD;
      DOP_STORE:  acc.kind = ACC_STORE;
      DOP_FWD:    acc.kind = ACC_FWD;
      DOP_BINV:   acc.kind = ACC_BINV;
      DOP_VICTIM: acc.kind = ACC_VICTIM;
      default:    acc.kind = ACC_FILL;
    endcase
    acc.from_wb = dop.from_wb;
    acc.set = dop.set;
    acc.way = dop.way;
    acc.beat = beat;
    acc.id = dop.id;
    acc.mshr = dop.mshr;
    acc.wb = dop.wb;
    acc.poison = dop.poison;
    acc.data_valid = 1'b1;
    acc.dest = dop.dest;
    acc.txn = dop.txn;
    acc.grant = dop.grant;
    acc.htag = dop.htag;
    acc.addr = dop.addr;
    return acc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BANKS
  logic        [  L2Banks-1:0] bank_push;
  logic        [  L2Banks-1:0] bank_head_valid;
  dop_t        [  L2Banks-1:0] bank_head;
  logic        [  L2Banks-1:0] bank_head_beat;
  logic        [  L2Banks-1:0] bank_grant;
  logic        [  L2Banks-1:0] bank_read;
  logic        [  L2Banks-1:0] bank_write;
  logic        [  L2Banks-1:0] bank_write_busy;
  data_t       [  L2Banks-1:0] bank_rdata;
  beat_check_t [  L2Banks-1:0] bank_rcheck;
  logic        [BankAddrW-1:0] write_addr;
  data_t                       write_data;
  beat_check_t                 write_check;

  for (genvar bank = 0; bank < L2Banks; bank++) begin : g_bank
    assign bank_push[bank] = dop_valid_i && (l2_set_bank(dop_i.set) == L2BankW'(bank));

    wf_l2_data_bank #(
        .QueueDepth(BankQueueDepth)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .dop_valid_i  (bank_push[bank]),
        .dop_i        (dop_i),
        .ready_o      (bank_ready_o[bank]),
        .head_valid_o (bank_head_valid[bank]),
        .head_o       (bank_head[bank]),
        .head_beat_o  (bank_head_beat[bank]),
        .grant_i      (bank_grant[bank]),
        .read_i       (bank_read[bank]),
        .write_i      (bank_write[bank]),
        .write_addr_i (write_addr),
        .write_data_i (write_data),
        .write_check_i(write_check),
        .read_data_o  (bank_rdata[bank]),
        .read_check_o (bank_rcheck[bank])
    );
  end

  // STAGE REGISTERS
  logic                          s1_valid_q;
  access_t                       s1_q;
  logic                          s2_valid_q;
  write_t                        s2_q;
  data_t                         s2_data_q;
  logic    [EccWordsPerBeat-1:0] s2_ue_q;  // words of a STORE beat that stay uncorrectable
  logic                          s2_poison_q;

  // A read of a bank waits for the writes to it that started earlier, so every op sees the
  // data of the older ops of its bank.
  always_comb begin
    for (int unsigned bank = 0; bank < L2Banks; bank++) begin
      bank_write_busy[bank] = (s1_valid_q && writes_array(s1_q.kind) &&
                               (l2_set_bank(s1_q.set) == L2BankW'(bank))) ||
          (s2_valid_q && writes_array(s2_q.kind) && (l2_set_bank(s2_q.set) == L2BankW'(bank)));
    end
  end

  // SOURCES
  access_t [NumSources-1:0] src_access;
  logic    [NumSources-1:0] src_valid;
  logic    [NumSources-1:0] src_ok;
  logic    [NumSources-1:0] src_req;
  logic                     wbgo_beat_q;

  always_comb begin
    for (int unsigned bank = 0; bank < L2Banks; bank++) begin
      src_access[bank] = dop_access(bank_head[bank], bank_head_beat[bank]);
    end

    src_access[SrcFbop] = '0;
    src_access[SrcFbop].kind = (fbop_i.op == CORE_STORE) ? ACC_FB_STORE : ACC_FB_LOAD;
    src_access[SrcFbop].id = fbop_i.id;
    src_access[SrcFbop].mshr = fbop_i.mshr;
    src_access[SrcFbop].beat = fbop_i.half;

    src_access[SrcWbgo] = '0;
    src_access[SrcWbgo].kind = ACC_WBGO;
    src_access[SrcWbgo].from_wb = 1'b1;
    src_access[SrcWbgo].wb = wbgo_i.wb;
    src_access[SrcWbgo].beat = wbgo_beat_q;
    src_access[SrcWbgo].poison = wbgo_i.poison;
    src_access[SrcWbgo].data_valid = wbgo_i.data_valid;
    src_access[SrcWbgo].htag = wbgo_i.htag;
    src_access[SrcWbgo].addr = wbgo_i.addr;
  end

  assign src_valid = {wbgo_valid_i, fbop_valid_i, bank_head_valid};

  // RESOURCE CHECKS
  logic [NumDatClasses-1:0] dat_room;
  logic                     fb_read_ok;

  always_comb begin
    for (int unsigned bank = 0; bank < L2Banks; bank++) begin
      src_ok[bank] = !(reads_array(src_access[bank].kind, src_access[bank].from_wb) &&
                       bank_write_busy[bank]) &&
          ((dat_class(src_access[bank].kind) & ~dat_room) == '0) &&
          !(reads_fb(src_access[bank].kind) && !fb_read_ok);
    end
    src_ok[SrcFbop] = fb_read_ok;
    src_ok[SrcWbgo] = dat_room[ClassWb];
  end

  assign src_req = src_valid & src_ok;

  // ARBITER
  logic                     start;
  logic    [NumSources-1:0] src_grant;
  logic    [   SourceW-1:0] src_idx;
  access_t                  acc;

  wf_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_req),
      .advance_i(1'b1),
      .valid_o  (start),
      .gnt_o    (src_grant),
      .idx_o    (src_idx)
  );

  assign acc = src_access[src_idx];

  // S0 READS
  logic               fb_re;
  logic [FbAddrW-1:0] fb_raddr;
  logic               wb_re;
  logic [WbAddrW-1:0] wb_raddr;

  for (genvar bank = 0; bank < L2Banks; bank++) begin : g_bank_grant
    assign bank_grant[bank] = src_grant[bank];
    assign bank_read[bank] = src_grant[bank] && reads_array(
        src_access[bank].kind, src_access[bank].from_wb
    );
  end

  assign fb_re = start && reads_fb(acc.kind);
  assign fb_raddr = {acc.mshr, acc.beat};
  assign wb_re = start && reads_wb(acc.kind, acc.from_wb);
  assign wb_raddr = {acc.wb, acc.beat};
  assign sd_rd_en_o = start && (acc.kind inside {ACC_STORE, ACC_FB_STORE});
  assign sd_rd_id_o = acc.id;
  assign fbop_ready_o = src_grant[SrcFbop];

  // The writeback entry is freed by this handshake, so it is taken with the read of beat 1.
  assign wbgo_ready_o = src_grant[SrcWbgo] && wbgo_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbgo_beat_q <= 1'b0;
    end else if (src_grant[SrcWbgo]) begin
      wbgo_beat_q <= !wbgo_beat_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      s1_q <= acc;
    end
  end

  // FILL BUFFERS
  logic                fb_we;
  logic  [FbAddrW-1:0] fb_waddr;
  data_t               fb_wdata;
  data_t               fb_rdata;
  logic  [FbBeats-1:0] fb_poison_q;
  logic                fb_store_now;
  logic                pend_valid_q;
  logic  [FbAddrW-1:0] pend_addr_q;
  data_t               pend_data_q;

  // A merged STORE beat yields the write port to fb_wr, which cannot wait, and is held until
  // the port is free. Fill-buffer reads wait meanwhile, so none sees the old beat.
  assign fb_store_now = s2_valid_q && (s2_q.kind == ACC_FB_STORE);
  assign fb_read_ok = !(s1_valid_q && (s1_q.kind == ACC_FB_STORE)) && !fb_store_now &&
      !pend_valid_q;

  always_comb begin
    fb_we = 1'b1;
    fb_waddr = pend_addr_q;
    fb_wdata = pend_data_q;
    if (fb_wr_valid_i) begin
      fb_waddr = {fb_wr_mshr_i, fb_wr_beat_i};
      fb_wdata = fb_wr_data_i;
    end else if (fb_store_now) begin
      fb_waddr = {s2_q.mshr, s2_q.beat};
      fb_wdata = s2_data_q;
    end else if (!pend_valid_q) begin
      fb_we = 1'b0;
    end
  end

  wf_ram_1r1w #(
      .Depth(FbBeats),
      .Width(DataW)
  ) u_fb_ram (
      .clk_i  (clk_i),
      .we_i   (fb_we),
      .waddr_i(fb_waddr),
      .wdata_i(fb_wdata),
      .re_i   (fb_re),
      .raddr_i(fb_raddr),
      .rdata_o(fb_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_poison_q  <= '0;
      pend_valid_q <= 1'b0;
    end else begin
      if (fb_wr_valid_i) begin
        fb_poison_q[{fb_wr_mshr_i, fb_wr_beat_i}] <= fb_wr_poison_i;
      end
      if (fb_store_now && fb_wr_valid_i) begin
        pend_valid_q <= 1'b1;
      end else if (!fb_wr_valid_i) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fb_store_now) begin
      pend_addr_q <= {s2_q.mshr, s2_q.beat};
      pend_data_q <= s2_data_q;
    end
  end

  // WRITEBACK DATA
  logic                wb_we;
  data_t               wb_rdata;
  logic  [WbBeats-1:0] wb_poison_q;

  assign wb_we = s2_valid_q && (s2_q.kind == ACC_VICTIM);

  wf_ram_1r1w #(
      .Depth(WbBeats),
      .Width(DataW)
  ) u_wb_ram (
      .clk_i  (clk_i),
      .we_i   (wb_we),
      .waddr_i({s2_q.wb, s2_q.beat}),
      .wdata_i(s2_data_q),
      .re_i   (wb_re),
      .raddr_i(wb_raddr),
      .rdata_o(wb_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_poison_q <= '0;
    end else if (wb_we) begin
      wb_poison_q[{s2_q.wb, s2_q.beat}] <= s2_poison_q;
    end
  end

  // S1 DECODE
  data_t                                                array_rdata;
  beat_check_t                                          array_rcheck;
  data_t                                                corrected;
  logic        [EccWordsPerBeat-1:0][EccWordCheckW-1:0] syndrome;
  logic        [EccWordsPerBeat-1:0]                    word_ce;
  logic        [EccWordsPerBeat-1:0]                    word_ue;

  // Banks that were not read give zero, so the read data is the OR of all banks.
  always_comb begin
    array_rdata  = '0;
    array_rcheck = '0;
    for (int unsigned bank = 0; bank < L2Banks; bank++) begin
      array_rdata |= bank_rdata[bank];
      array_rcheck |= bank_rcheck[bank];
    end
  end

  for (genvar word = 0; word < EccWordsPerBeat; word++) begin : g_dec
    wf_secded_dec #(
        .Width(EccWordW)
    ) u_dec (
        .code_i({
          array_rcheck[word*EccWordCheckW+:EccWordCheckW], array_rdata[word*EccWordW+:EccWordW]
        }),
        .data_o(corrected[word*EccWordW+:EccWordW]),
        .syndrome_o(syndrome[word]),
        .ce_o(word_ce[word]),
        .ue_o(word_ue[word])
    );
  end

  // S1 BEAT
  logic  s1_array;
  logic  s1_fb;
  data_t beat_data;
  logic  beat_ue;
  logic  beat_poison;
  data_t merged;

  assign s1_array = s1_valid_q && reads_array(s1_q.kind, s1_q.from_wb);
  assign s1_fb = reads_fb(s1_q.kind);
  assign beat_data = s1_array ? corrected : s1_fb ? fb_rdata : wb_rdata;
  assign beat_ue = s1_array && (word_ue != '0);

  always_comb begin
    if (s1_array) begin
      beat_poison = s1_q.poison || beat_ue;
    end else if (s1_fb) begin
      beat_poison = fb_poison_q[{s1_q.mshr, s1_q.beat}];
    end else begin
      beat_poison = s1_q.poison || wb_poison_q[{s1_q.wb, s1_q.beat}];
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < StrobeW; byte_idx++) begin
      merged[byte_idx*8+:8] = sd_rd_strobe_i[byte_idx] ? sd_rd_data_i[byte_idx*8+:8]
                                                        : beat_data[byte_idx*8+:8];
    end
  end

  // CORE RESPONSES
  logic rsp_valid_d;

  assign rsp_valid_d = s1_valid_q &&
      (s1_q.kind inside {ACC_LOAD, ACC_STORE, ACC_FB_LOAD, ACC_FB_STORE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_rsp_valid_o <= 1'b0;
      dp_rsp_o <= '0;
    end else begin
      dp_rsp_valid_o <= rsp_valid_d;
      if (rsp_valid_d) begin
        dp_rsp_o.id <= s1_q.id;
        dp_rsp_o.error <= beat_poison;
        dp_rsp_o.data <= (s1_q.kind inside {ACC_LOAD, ACC_FB_LOAD}) ? beat_data : '0;
      end
    end
  end

  // ERROR EVENTS
  // One event per beat: the first uncorrectable word, else the first corrected one.
  logic       err_valid_d;
  logic [1:0] err_word;
  logic       err_ue;

  assign err_valid_d = s1_array && ((word_ce | word_ue) != '0);

  assign err_ue = (word_ue != '0);

  always_comb begin
    err_word = '0;
    for (int word = EccWordsPerBeat - 1; word >= 0; word--) begin
      if (err_ue ? word_ue[word] : word_ce[word]) begin
        err_word = 2'(word);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_err_valid_o <= 1'b0;
      data_err_o <= '0;
    end else begin
      data_err_valid_o <= err_valid_d;
      if (err_valid_d) begin
        data_err_o.cls <= err_ue ? L2ERR_DATA_UE : L2ERR_DATA_CE;
        data_err_o.array <= L2ARR_DATA;
        data_err_o.set <= s1_q.set;
        data_err_o.way <= s1_q.way;
        data_err_o.word <= {s1_q.beat, err_word};
        data_err_o.syndrome <= syndrome[err_word];
        data_err_o.addr <= s1_q.addr;
        data_err_o.txn <= '0;
      end
    end
  end

  // POISON ISSUE
  // The data path never waits for the tag pipeline here, because a poison op may wait for room
  // in a bank queue. When the queue is full the request is dropped. The beat stays
  // uncorrectable in the array (a STORE keeps it so), so the next read of it reports it again.
  logic          poison_want;
  logic          poison_push;
  logic          poison_in_ready;
  poison_issue_t poison_entry;

  assign poison_want = s1_valid_q && may_poison(s1_q.kind, s1_q.from_wb, s1_q.poison) && beat_ue;
  assign poison_push = poison_want && poison_in_ready;
  assign poison_entry.addr = s1_q.addr;
  assign poison_entry.way = s1_q.way;

  wf_fifo #(
      .Width($bits(poison_issue_t)),
      .Depth(PoisonDepth)
  ) u_poison_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (poison_push),
      .in_ready_o (poison_in_ready),
      .in_data_i  (poison_entry),
      .out_valid_o(poison_issue_valid_o),
      .out_ready_i(poison_issue_ready_i),
      .out_data_o (poison_issue_o)
  );

  // DAT OUT
  logic          [NumDatClasses-1:0] dat_push;
  fwd_dat_flit_t                     fwd_flit;
  dat_in_flit_t                      home_flit;

  assign dat_push = s1_valid_q ? dat_class(s1_q.kind) : '0;

  assign fwd_flit.src = agent_id_i;
  assign fwd_flit.dest = s1_q.dest;
  assign fwd_flit.txn = s1_q.txn;
  assign fwd_flit.addr = s1_q.addr;
  assign fwd_flit.beat = s1_q.beat;
  assign fwd_flit.grant = s1_q.grant;
  assign fwd_flit.poison = beat_poison;
  assign fwd_flit.data = beat_data;

  assign home_flit.src = agent_id_i;
  assign home_flit.htag = s1_q.htag;
  assign home_flit.beat = s1_q.beat;
  assign home_flit.poison = beat_poison;
  assign home_flit.data_valid = s1_q.data_valid;
  assign home_flit.data = s1_q.data_valid ? beat_data : '0;

  wf_l2_data_out u_dat_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_i      (start ? dat_class(acc.kind) : '0),
      .room_o         (dat_room),
      .push_i         (dat_push),
      .push_fwd_i     (fwd_flit),
      .push_home_i    (home_flit),
      .push_slice_i   (line_slice(s1_q.addr)),
      .dat_out_valid_o(dat_out_valid_o),
      .dat_out_o      (dat_out_o),
      .dat_out_slice_o(dat_out_slice_o),
      .dat_out_crd_i  (dat_out_crd_i)
  );

  // S2 REGISTERS
  logic s2_valid_d;

  assign s2_valid_d = s1_valid_q &&
      (s1_q.kind inside {ACC_STORE, ACC_FILL, ACC_VICTIM, ACC_FB_STORE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s2_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_d) begin
      s2_q.kind <= s1_q.kind;
      s2_q.set <= s1_q.set;
      s2_q.way <= s1_q.way;
      s2_q.beat <= s1_q.beat;
      s2_q.mshr <= s1_q.mshr;
      s2_q.wb <= s1_q.wb;
      s2_data_q <= (s1_q.kind inside {ACC_STORE, ACC_FB_STORE}) ? merged : beat_data;
      s2_ue_q <= (s1_q.kind == ACC_STORE) ? word_ue : '0;
      s2_poison_q <= beat_poison;
    end
  end

  // S2 ARRAY WRITE
  logic                                                   array_write;
  logic                                                   inject;
  logic [EccWordsPerBeat-1:0][EccWordW+EccWordCheckW-1:0] word_code;
  logic [      BeatCodeW-1:0]                             flip;
  logic [      BeatCodeW-1:0]                             beat_code;

  assign array_write = s2_valid_q && writes_array(s2_q.kind);
  assign inject = array_write && inject_data_i.arm;

  for (genvar word = 0; word < EccWordsPerBeat; word++) begin : g_enc
    wf_secded_enc #(
        .Width(EccWordW)
    ) u_enc (
        .data_i(s2_data_q[word*EccWordW+:EccWordW]),
        .code_o(word_code[word])
    );
  end

  // Injected bits count over {check, data} of the beat. A STORE into an uncorrectable word
  // flips two of its check bits, so the word stays uncorrectable until the next fill.
  always_comb begin
    flip = '0;
    for (int unsigned pos = 0; pos < BeatCodeW; pos++) begin
      if (inject && ((9'(pos) == inject_data_i.bit_pos) ||
                     (inject_data_i.two_bit && (9'(pos) == inject_data_i.bit_pos + 9'd1)))) begin
        flip[pos] = 1'b1;
      end
    end
    for (int unsigned word = 0; word < EccWordsPerBeat; word++) begin
      if (s2_ue_q[word]) begin
        flip[DataW+word*EccWordCheckW]   = !flip[DataW+word*EccWordCheckW];
        flip[DataW+word*EccWordCheckW+1] = !flip[DataW+word*EccWordCheckW+1];
      end
    end
  end

  always_comb begin
    for (int unsigned word = 0; word < EccWordsPerBeat; word++) begin
      beat_code[word*EccWordW+:EccWordW] = word_code[word][EccWordW-1:0];
      beat_code[DataW+word*EccWordCheckW+:EccWordCheckW] = word_code[word][EccWordW+:EccWordCheckW];
    end
  end

  assign write_addr  = {l2_set_row(s2_q.set), s2_q.way, s2_q.beat};
  assign write_data  = beat_code[DataW-1:0] ^ flip[DataW-1:0];
  assign write_check = beat_code[BeatCodeW-1:DataW] ^ flip[BeatCodeW-1:DataW];

  for (genvar bank = 0; bank < L2Banks; bank++) begin : g_bank_write
    assign bank_write[bank] = array_write && (l2_set_bank(s2_q.set) == L2BankW'(bank));
  end

  assign inject_data_taken_o = inject;

  // S2 COMPLETIONS
  assign wb_copy_done_valid_o = s2_valid_q && (s2_q.kind == ACC_VICTIM) && s2_q.beat;
  assign wb_copy_done_o = s2_q.wb;
  assign wb_read_done_valid_o = s1_valid_q && (s1_q.kind inside {ACC_FWD, ACC_BINV}) &&
      s1_q.from_wb && s1_q.beat;
  assign wb_read_done_o = s1_q.wb;
  assign fb_free_valid_o = s2_valid_q && (s2_q.kind == ACC_FILL) && s2_q.beat;
  assign fb_free_o = s2_q.mshr;

  // ASSERTIONS
  `WF_ASSERT(FbopStable_A, fbop_valid_i && !fbop_ready_o |=> fbop_valid_i && $stable(fbop_i))
  `WF_ASSERT(WbgoStable_A, wbgo_valid_i && !wbgo_ready_o |=> wbgo_valid_i && $stable(wbgo_i))
  `WF_ASSERT_IMPLIES(WbgoHeld_A, wbgo_beat_q, wbgo_valid_i)
  `WF_ASSERT(PoisonStable_A,
             poison_issue_valid_o && !poison_issue_ready_i |=> poison_issue_valid_o && $stable
             (poison_issue_o))
  `WF_ASSERT_NEVER(PendAndStore_A, pend_valid_q && fb_store_now)
  `WF_ASSERT_NEVER(FbReadWritten_A,
                   fb_re && fb_wr_valid_i && (fb_raddr == {fb_wr_mshr_i, fb_wr_beat_i}))
  `WF_ASSERT_NEVER(WbReadCopied_A, wb_re && wb_we && (wb_raddr[WbAddrW-1:1] == s2_q.wb))
  `WF_ASSERT_NEVER(BankReadWritten_A, (bank_read & bank_write) != '0)
  `WF_ASSERT_IMPLIES(InjectTaken_A, inject_data_taken_o, inject_data_i.arm && array_write)
  `WF_ASSERT_KNOWN(StartKnown_A, start)
  `WF_ASSERT_KNOWN(DopValidKnown_A, dop_valid_i)
  `WF_ASSERT_KNOWN(FbWrValidKnown_A, fb_wr_valid_i)
  `WF_ASSERT_KNOWN(RspValidKnown_A, dp_rsp_valid_o)

  // The victim copy or forward behind an older write to its bank waits for that write.
  `WF_COVER(ReadBehindWrite_C,
            (src_valid[L2Banks-1:0] & bank_write_busy & ~src_ok[L2Banks-1:0]) != '0)
  `WF_COVER(VictimBehindStore_C,
            s2_valid_q && (s2_q.kind == ACC_STORE) && bank_head_valid[l2_set_bank(s2_q.set
            )] && (bank_head[l2_set_bank(s2_q.set)].kind == DOP_VICTIM))
  `WF_COVER(FbStoreYields_C, fb_store_now && fb_wr_valid_i)
  `WF_COVER(StoreIntoUe_C, s1_valid_q && (s1_q.kind == ACC_STORE) && beat_ue)
  `WF_COVER(PoisonDropped_C, poison_want && !poison_in_ready)
  `WF_COVER(ForwardFromWb_C, s1_valid_q && (s1_q.kind == ACC_FWD) && s1_q.from_wb)
  `WF_COVER(CorrectedLoad_C, s1_array && (s1_q.kind == ACC_LOAD) && (word_ce != '0))
  `WF_COVER(AllSourcesWait_C, $countones(src_req) > 2)

endmodule
