// Tag pipeline of the L2.
`include "wf_assert.svh"

module wf_l2_tag_pipe
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic fatal_i,
    input logic core_issue_valid_i,
    output logic core_issue_ready_o,
    input core_issue_t core_issue_i,
    input logic snp_issue_valid_i,
    output logic snp_issue_ready_o,
    input snp_issue_t snp_issue_i,
    input logic fill_issue_valid_i,
    output logic fill_issue_ready_o,
    input fill_issue_t fill_issue_i,
    input logic poison_issue_valid_i,
    output logic poison_issue_ready_o,
    input poison_issue_t poison_issue_i,
    output logic core_res_valid_o,
    output core_res_t core_res_o,
    output logic snp_res_valid_o,
    output snp_res_t snp_res_o,
    output logic mshr_alloc_valid_o,
    output mshr_alloc_t mshr_alloc_o,
    output logic mshr_conv_valid_o,
    output mshr_t mshr_conv_o,
    output logic fill_installed_valid_o,
    output mshr_t fill_installed_o,
    output logic wb_alloc_valid_o,
    output wb_alloc_t wb_alloc_o,
    output logic wb_update_valid_o,
    output wb_update_t wb_update_o,
    output logic dop_valid_o,
    output dop_t dop_o,
    input logic [L2Banks-1:0] bank_ready_i,
    input mshr_mask_t mshr_valid_i,
    input line_addr_t [NumMshr-1:0] mshr_addr_i,
    input l2_way_t [NumMshr-1:0] mshr_way_i,
    input mshr_mask_t mshr_upg_i,
    input mshr_gen_t [NumMshr-1:0] mshr_next_gen_i,
    input mshr_mask_t mshr_held_i,
    input line_addr_t [NumMshr-1:0] mshr_held_addr_i,
    input wb_mask_t wb_valid_i,
    input line_addr_t [NumWb-1:0] wb_addr_i,
    input l2_state_e [NumWb-1:0] wb_state_i,
    input wb_mask_t wb_copy_busy_i,
    input wb_mask_t wb_poison_i,
    input logic wb_avail_i,
    input wb_t wb_avail_idx_i,
    output logic tag_err_valid_o,
    output l2_err_evt_t tag_err_o,
    input l2_inject_t inject_tag_i,
    output logic inject_tag_taken_o
);

  // RESET SWEEP
  logic    init_done_q;
  l2_row_t sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_row_q <= '0;
    end else if (!init_done_q) begin
      sweep_row_q <= sweep_row_q + l2_row_t'(1);
      if (sweep_row_q == l2_row_t'(L2RowsPerBank - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // STAGE REGISTERS
  logic                            t1_valid_q;
  pop_kind_e                       t1_kind_q;
  line_addr_t                      t1_line_q;
  core_issue_t                     t1_core_q;
  snp_issue_t                      t1_snp_q;
  fill_issue_t                     t1_fill_q;
  poison_issue_t                   t1_poison_q;

  logic                            t2_valid_q;
  pop_kind_e                       t2_kind_q;
  line_addr_t                      t2_line_q;
  core_issue_t                     t2_core_q;
  snp_issue_t                      t2_snp_q;
  fill_issue_t                     t2_fill_q;
  poison_issue_t                   t2_poison_q;
  logic                            t2_may_write_q;  // the row may be written at T2
  logic                            t2_may_touch_q;  // the PLRU bits are written at T2
  l2_tag_word_t  [     L2Ways-1:0] t2_words_q;
  l2_way_mask_t                    t2_hit_q;
  logic                            t2_ce_q;
  logic                            t2_ue_q;
  l2_way_t                         t2_err_way_q;
  logic          [L2TagCheckW-1:0] t2_err_syndrome_q;
  logic          [      PlruW-1:0] t2_plru_q;
  mshr_mask_t                      t2_mshr_match_q;
  l2_way_mask_t                    t2_reserved_q;
  mshr_mask_t                      t2_mshr_usable_q;
  wb_mask_t                        t2_wb_match_q;

  l2_set_t                         t1_set;
  l2_set_t                         t2_set;
  l2_bank_t                        t1_bank;
  l2_bank_t                        t2_bank;

  assign t1_set  = line_set(t1_line_q);
  assign t2_set  = line_set(t2_line_q);
  assign t1_bank = l2_set_bank(t1_set);
  assign t2_bank = l2_set_bank(t2_set);

  // T0: ISSUE
  // Fill beats snoop, which beats poison, which beats the core. A bank that the op at T2 may
  // write this cycle is not read, and an op waits for room in its bank's data-op queue.
  logic       [L2Banks-1:0] bank_open;
  l2_bank_t                 fill_bank;
  l2_bank_t                 snp_bank;
  l2_bank_t                 poison_bank;
  l2_bank_t                 core_bank;
  logic                     fill_ok;
  logic                     snp_ok;
  logic                     poison_ok;
  logic                     core_ok;
  logic                     fill_take;
  logic                     snp_take;
  logic                     poison_take;
  logic                     core_take;
  logic                     t0_valid;
  pop_kind_e                t0_kind;
  line_addr_t               t0_line;
  l2_set_t                  t0_set;
  l2_bank_t                 t0_bank;

  always_comb begin
    for (int unsigned bank = 0; bank < L2Banks; bank++) begin
      bank_open[bank] = init_done_q && bank_ready_i[bank] &&
          !(t2_valid_q && t2_may_write_q && (t2_bank == l2_bank_t'(bank)));
    end
  end

  assign fill_bank            = l2_set_bank(line_set(fill_issue_i.addr));
  assign snp_bank             = l2_set_bank(line_set(snp_issue_i.addr));
  assign poison_bank          = l2_set_bank(line_set(poison_issue_i.addr));
  assign core_bank            = l2_set_bank(line_set(half_line(core_issue_i.addr)));

  assign fill_ok              = bank_open[fill_bank];
  assign fill_take            = fill_issue_valid_i && fill_ok;
  assign snp_ok               = bank_open[snp_bank] && !fill_take;
  assign snp_take             = snp_issue_valid_i && snp_ok;
  assign poison_ok            = bank_open[poison_bank] && !fill_take && !snp_take;
  assign poison_take          = poison_issue_valid_i && poison_ok;
  assign core_ok              = bank_open[core_bank] && !fill_take && !snp_take && !poison_take;
  assign core_take            = core_issue_valid_i && core_ok;

  // A source's payload is not defined while it is idle, so its ready is its take.
  assign fill_issue_ready_o   = fill_take;
  assign snp_issue_ready_o    = snp_take;
  assign poison_issue_ready_o = poison_take;
  assign core_issue_ready_o   = core_take;

  assign t0_valid             = fill_take || snp_take || poison_take || core_take;

  always_comb begin
    if (fill_take) begin
      t0_kind = POP_FILL;
      t0_line = fill_issue_i.addr;
    end else if (snp_take) begin
      t0_kind = POP_SNOOP;
      t0_line = snp_issue_i.addr;
    end else if (poison_take) begin
      t0_kind = POP_POISON;
      t0_line = poison_issue_i.addr;
    end else begin
      t0_kind = POP_CORE;
      t0_line = half_line(core_issue_i.addr);
    end
  end

  assign t0_set  = line_set(t0_line);
  assign t0_bank = l2_set_bank(t0_set);

  // BANKS
  // The row address follows the op at T2 whenever it may write, so the late write enable
  // selects nothing. A PLRU word written this cycle is not read, and the bypass supplies it.
  logic                                row_write;
  logic [L2TagRowW-1:0]                row_wdata;
  logic [    PlruW-1:0]                plru_wdata;
  logic                                plru_write;
  logic [  L2Banks-1:0][L2TagRowW-1:0] row_rdata;
  logic [  L2Banks-1:0][    PlruW-1:0] plru_rdata;
  logic [  L2Banks-1:0]                bank_read;
  logic [  L2Banks-1:0]                bank_write;
  logic [  L2Banks-1:0]                bank_plru_write;
  logic [  L2Banks-1:0]                bank_plru_read;

  assign plru_write = t2_valid_q && t2_may_touch_q;

  for (genvar bank = 0; bank < L2Banks; bank++) begin : g_bank
    logic    t2_here;
    l2_row_t row_addr;
    l2_row_t plru_waddr;

    assign t2_here = t2_valid_q && (t2_bank == l2_bank_t'(bank));
    assign bank_read[bank] = t0_valid && (t0_bank == l2_bank_t'(bank));
    assign bank_write[bank] = !init_done_q || (t2_here && row_write);
    assign bank_plru_write[bank] = !init_done_q || (t2_here && plru_write);
    assign plru_waddr = init_done_q ? l2_set_row(t2_set) : sweep_row_q;
    assign bank_plru_read[bank] = bank_read[bank] &&
        !(bank_plru_write[bank] && (plru_waddr == l2_set_row(
        t0_set
    )));

    always_comb begin
      if (!init_done_q) begin
        row_addr = sweep_row_q;
      end else if (t2_here && t2_may_write_q) begin
        row_addr = l2_set_row(t2_set);
      end else begin
        row_addr = l2_set_row(t0_set);
      end
    end

    wf_l2_tag_bank u_bank (
        .clk_i       (clk_i),
        .row_en_i    (bank_read[bank] || bank_write[bank]),
        .row_we_i    (bank_write[bank]),
        .row_addr_i  (row_addr),
        .row_wdata_i (row_wdata),
        .row_rdata_o (row_rdata[bank]),
        .plru_re_i   (bank_plru_read[bank]),
        .plru_raddr_i(l2_set_row(t0_set)),
        .plru_rdata_o(plru_rdata[bank]),
        .plru_we_i   (bank_plru_write[bank]),
        .plru_waddr_i(plru_waddr),
        .plru_wdata_i(init_done_q ? plru_wdata : '0)
    );
  end

  // T0 TO T1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_kind_q  <= POP_CORE;
      t1_line_q  <= '0;
    end else begin
      t1_valid_q <= t0_valid;
      if (t0_valid) begin
        t1_kind_q <= t0_kind;
        t1_line_q <= t0_line;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_valid) begin
      t1_core_q   <= core_issue_i;
      t1_snp_q    <= snp_issue_i;
      t1_fill_q   <= fill_issue_i;
      t1_poison_q <= poison_issue_i;
    end
  end

  // T1: DECODE AND COMPARE
  // A bank that was not read gives zero, so the row read is the OR of the banks.
  logic         [  L2TagRowW-1:0] t1_row;
  l2_tag_word_t [     L2Ways-1:0] t1_words;
  l2_way_mask_t                   t1_hit;
  l2_way_mask_t                   t1_modified;
  logic                           t1_ce;
  logic                           t1_ue;
  l2_way_t                        t1_err_way;
  logic         [L2TagCheckW-1:0] t1_err_syndrome;

  always_comb begin
    t1_row = '0;
    for (int unsigned bank = 0; bank < L2Banks; bank++) begin
      t1_row |= row_rdata[bank];
    end
  end

  wf_l2_tag_decode u_decode (
      .row_i         (t1_row),
      .tag_i         (line_tag(t1_line_q)),
      .words_o       (t1_words),
      .hit_o         (t1_hit),
      .modified_o    (t1_modified),
      .ce_o          (t1_ce),
      .ue_o          (t1_ue),
      .err_way_o     (t1_err_way),
      .err_syndrome_o(t1_err_syndrome)
  );

  // MSHR and writeback CAMs, with the ways that MSHRs hold in this set
  mshr_mask_t   t1_mshr_match;
  mshr_mask_t   t1_mshr_usable;
  l2_way_mask_t t1_reserved;
  wb_mask_t     t1_wb_match;

  always_comb begin
    t1_reserved = '0;
    for (int unsigned mshr = 0; mshr < NumMshr; mshr++) begin
      t1_mshr_match[mshr] = mshr_valid_i[mshr] && (mshr_addr_i[mshr] == t1_line_q);
      t1_mshr_usable[mshr] = !mshr_valid_i[mshr] &&
          !(mshr_held_i[mshr] && (mshr_held_addr_i[mshr] == t1_line_q));
      if (mshr_valid_i[mshr] && (line_set(mshr_addr_i[mshr]) == t1_set)) begin
        t1_reserved[mshr_way_i[mshr]] = 1'b1;
      end
    end
    for (int unsigned wb = 0; wb < NumWb; wb++) begin
      t1_wb_match[wb] = wb_valid_i[wb] && (wb_addr_i[wb] == t1_line_q);
    end
  end

  // Only a core op that hits for a LOAD, or for a STORE to M, on a clean row that no op ahead
  // rewrites is known to leave the row alone.
  logic t1_pending;
  logic t1_may_write;

  assign t1_pending = t2_valid_q && t2_may_write_q && (t2_set == t1_set);
  assign t1_may_write = (t1_kind_q != POP_CORE) || t1_pending || t1_ce || (t1_hit == '0) ||
      ((t1_core_q.op == CORE_STORE) && (t1_modified == '0));

  // T1 TO T2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q     <= 1'b0;
      t2_kind_q      <= POP_CORE;
      t2_line_q      <= '0;
      t2_may_write_q <= 1'b0;
      t2_may_touch_q <= 1'b0;
      t2_ce_q        <= 1'b0;
      t2_ue_q        <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
      if (t1_valid_q) begin
        t2_kind_q      <= t1_kind_q;
        t2_line_q      <= t1_line_q;
        t2_may_write_q <= t1_may_write;
        t2_may_touch_q <= t1_kind_q inside {POP_CORE, POP_FILL};
        t2_ce_q        <= t1_ce;
        t2_ue_q        <= t1_ue;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) begin
      t2_core_q         <= t1_core_q;
      t2_snp_q          <= t1_snp_q;
      t2_fill_q         <= t1_fill_q;
      t2_poison_q       <= t1_poison_q;
      t2_words_q        <= t1_words;
      t2_hit_q          <= t1_hit;
      t2_err_way_q      <= t1_err_way;
      t2_err_syndrome_q <= t1_err_syndrome;
      t2_plru_q         <= plru_rdata[t1_bank];
      t2_mshr_match_q   <= t1_mshr_match;
      t2_reserved_q     <= t1_reserved;
      t2_mshr_usable_q  <= t1_mshr_usable;
      t2_wb_match_q     <= t1_wb_match;
    end
  end

  // T2: BYPASS
  logic                      bypassed;
  l2_tag_word_t [L2Ways-1:0] m_words;
  l2_way_mask_t              m_hit;
  logic                      m_ce;
  logic                      m_ue;
  logic         [ PlruW-1:0] m_plru;
  mshr_mask_t                m_mshr_active;
  l2_way_mask_t              m_reserved;
  mshr_mask_t                m_mshr_usable;
  wb_mask_t                  m_wb_hit;
  l2_state_e    [ NumWb-1:0] m_wb_state;
  wb_mask_t                  m_wb_busy;
  wb_mask_t                  m_wb_poison;
  l2_tag_word_t [L2Ways-1:0] row_words;
  mshr_mask_t                installed_q;

  wf_l2_tag_bypass u_bypass (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_q),
      .t2_valid_i        (t2_valid_q),
      .t1_set_i          (t1_set),
      .t1_line_i         (t1_line_q),
      .t2_set_i          (t2_set),
      .t2_line_i         (t2_line_q),
      .ram_words_i       (t2_words_q),
      .ram_hit_i         (t2_hit_q),
      .ram_ce_i          (t2_ce_q),
      .ram_ue_i          (t2_ue_q),
      .ram_plru_i        (t2_plru_q),
      .mshr_match_i      (t2_mshr_match_q),
      .reserved_i        (t2_reserved_q),
      .mshr_usable_i     (t2_mshr_usable_q),
      .wb_match_i        (t2_wb_match_q),
      .row_write_i       (row_write),
      .row_words_i       (row_words),
      .plru_write_i      (plru_write),
      .plru_bits_i       (plru_wdata),
      .mshr_alloc_valid_i(mshr_alloc_valid_o),
      .mshr_alloc_id_i   (mshr_alloc_o.mshr),
      .mshr_alloc_way_i  (mshr_alloc_o.way),
      .wb_alloc_valid_i  (wb_alloc_valid_o),
      .wb_alloc_i        (wb_alloc_o),
      .mshr_valid_i      (mshr_valid_i),
      .installed_i       (installed_q),
      .wb_valid_i        (wb_valid_i),
      .wb_state_i        (wb_state_i),
      .wb_copy_busy_i    (wb_copy_busy_i),
      .wb_poison_i       (wb_poison_i),
      .bypassed_o        (bypassed),
      .words_o           (m_words),
      .hit_o             (m_hit),
      .ce_o              (m_ce),
      .ue_o              (m_ue),
      .plru_o            (m_plru),
      .mshr_active_o     (m_mshr_active),
      .reserved_o        (m_reserved),
      .mshr_usable_o     (m_mshr_usable),
      .wb_hit_o          (m_wb_hit),
      .wb_state_o        (m_wb_state),
      .wb_busy_o         (m_wb_busy),
      .wb_poison_o       (m_wb_poison)
  );

  // T2: DECIDE
  logic    ue_stop_q;
  logic    stop;
  l2_way_t write_way;
  logic    plru_touch;

  assign stop = fatal_i || ue_stop_q;

  wf_l2_tag_decide u_decide (
      .valid_i               (t2_valid_q),
      .kind_i                (t2_kind_q),
      .core_i                (t2_core_q),
      .snp_i                 (t2_snp_q),
      .fill_i                (t2_fill_q),
      .poison_i              (t2_poison_q),
      .line_i                (t2_line_q),
      .stop_i                (stop),
      .words_i               (m_words),
      .hit_i                 (m_hit),
      .ce_i                  (m_ce),
      .ue_i                  (m_ue),
      .plru_i                (m_plru),
      .mshr_active_i         (m_mshr_active),
      .mshr_upg_i            (mshr_upg_i),
      .reserved_i            (m_reserved),
      .mshr_usable_i         (m_mshr_usable),
      .mshr_next_gen_i       (mshr_next_gen_i),
      .wb_hit_i              (m_wb_hit),
      .wb_state_i            (m_wb_state),
      .wb_busy_i             (m_wb_busy),
      .wb_poison_i           (m_wb_poison),
      .wb_avail_i            (wb_avail_i),
      .wb_avail_idx_i        (wb_avail_idx_i),
      .core_res_valid_o      (core_res_valid_o),
      .core_res_o            (core_res_o),
      .snp_res_valid_o       (snp_res_valid_o),
      .snp_res_o             (snp_res_o),
      .mshr_alloc_valid_o    (mshr_alloc_valid_o),
      .mshr_alloc_o          (mshr_alloc_o),
      .mshr_conv_valid_o     (mshr_conv_valid_o),
      .mshr_conv_o           (mshr_conv_o),
      .fill_installed_valid_o(fill_installed_valid_o),
      .fill_installed_o      (fill_installed_o),
      .wb_alloc_valid_o      (wb_alloc_valid_o),
      .wb_alloc_o            (wb_alloc_o),
      .wb_update_valid_o     (wb_update_valid_o),
      .wb_update_o           (wb_update_o),
      .dop_valid_o           (dop_valid_o),
      .dop_o                 (dop_o),
      .row_write_o           (row_write),
      .row_words_o           (row_words),
      .write_way_o           (write_way),
      .plru_touch_o          (plru_touch),
      .plru_o                (plru_wdata)
  );

  // FILLED MSHRS AND FAIL-STOP
  // An uncorrectable row stops the pipeline at once, ahead of the fatal status from the RAS unit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installed_q <= '0;
      ue_stop_q   <= 1'b0;
    end else begin
      installed_q <= (installed_q &
          ~(mshr_alloc_valid_o ? mshr_mask_t'(1) << mshr_alloc_o.mshr : '0)) |
          (fill_installed_valid_o ? mshr_mask_t'(1) << fill_installed_o : '0);
      if (t2_valid_q && m_ue) begin
        ue_stop_q <= 1'b1;
      end
    end
  end

  // T2: ENCODE AND WRITE
  // The armed injection flips one or two bits of the code word of the way that the write changes.
  logic [L2TagCodeW-1:0] inject_mask;
  logic                  inject_apply;

  always_comb begin
    for (int unsigned pos = 0; pos < L2TagCodeW; pos++) begin
      inject_mask[pos] = (9'(pos) == inject_tag_i.bit_pos) ||
          (inject_tag_i.two_bit && (9'(pos) == inject_tag_i.bit_pos + 9'd1));
    end
  end

  assign inject_apply = inject_tag_i.arm && row_write && init_done_q;
  assign inject_tag_taken_o = inject_apply;

  for (genvar way = 0; way < L2Ways; way++) begin : g_encode
    logic [L2TagCodeW-1:0] code;

    wf_secded_enc #(
        .Width(L2TagWordW)
    ) u_enc (
        .data_i(row_words[way]),
        .code_o(code)
    );

    // The sweep writes the all-invalid row, whose code is zero.
    assign row_wdata[way*L2TagCodeW+:L2TagCodeW] = !init_done_q ? '0 :
        (inject_apply && (write_way == l2_way_t'(way))) ? code ^ inject_mask : code;
  end

  // ERROR EVENTS
  logic        err_valid_q;
  l2_err_evt_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= t2_valid_q && (m_ce || m_ue);
      if (t2_valid_q && (m_ce || m_ue)) begin
        err_q.cls      <= m_ue ? L2ERR_TAG_UE : L2ERR_TAG_CE;
        err_q.array    <= L2ARR_TAG;
        err_q.set      <= t2_set;
        err_q.way      <= t2_err_way_q;
        err_q.word     <= '0;
        err_q.syndrome <= 8'(t2_err_syndrome_q);
        err_q.addr     <= t2_line_q;
        err_q.txn      <= (t2_kind_q == POP_SNOOP) ? t2_snp_q.req_txn : '0;
      end
    end
  end

  assign tag_err_valid_o = err_valid_q;
  assign tag_err_o       = err_q;

  // ASSERTIONS
  logic [L2Banks-1:0] bank_waiting;

  always_comb begin
    bank_waiting = '0;
    bank_waiting[fill_bank] = bank_waiting[fill_bank] | fill_issue_valid_i;
    bank_waiting[snp_bank] = bank_waiting[snp_bank] | snp_issue_valid_i;
    bank_waiting[poison_bank] = bank_waiting[poison_bank] | poison_issue_valid_i;
    bank_waiting[core_bank] = bank_waiting[core_bank] | core_issue_valid_i;
  end

  `WF_ASSERT(OneIssue, $onehot0({fill_take, snp_take, poison_take, core_take}))
  `WF_ASSERT_NEVER(IssueBeforeSweep, !init_done_q && t0_valid)
  `WF_ASSERT(InitDoneStays, init_done_q |=> init_done_q)
  `WF_ASSERT_NEVER(BankReadAndWrite, init_done_q && ((bank_read & bank_write) != '0))
  `WF_ASSERT_IMPLIES(WriteWasAnnounced, row_write, t2_may_write_q)
  `WF_ASSERT_IMPLIES(TouchWasAnnounced, plru_touch, t2_may_touch_q)
  `WF_ASSERT_IMPLIES(WbAllocFree, wb_alloc_valid_o, !wb_valid_i[wb_alloc_o.wb])

  // The bypass covers one cycle, so the MSHR file and the writeback buffer must show every
  // allocation, conversion and update of T2 in their views from the next cycle on.
`ifndef FORMAL
  `WF_ASSERT(MshrAllocSeen, mshr_alloc_valid_o |=> mshr_valid_i[$past(mshr_alloc_o.mshr)])
  `WF_ASSERT(WbAllocSeen, wb_alloc_valid_o |=> wb_valid_i[$past(wb_alloc_o.wb)])
  `WF_ASSERT(UpgAllocSeen, mshr_alloc_valid_o && (mshr_alloc_o.op == REQ_UPG) |=> mshr_upg_i[$past
                           (mshr_alloc_o.mshr)])
  `WF_ASSERT(ConvSeen, mshr_conv_valid_o |=> !mshr_upg_i[$past(mshr_conv_o)])
  `WF_ASSERT(WbUpdateSeen, wb_update_valid_o |=> wb_state_i[$past(wb_update_o.wb)] == $past
                           (wb_update_o.state))
`endif

  `WF_ASSERT_KNOWN(CoreResValidKnown, core_res_valid_o)
  `WF_ASSERT_KNOWN(SnpResValidKnown, snp_res_valid_o)
  `WF_ASSERT_KNOWN(DopValidKnown, dop_valid_o)
  `WF_ASSERT_KNOWN(RowWriteKnown, row_write)

  `WF_COVER(RowBypassed, t2_valid_q && bypassed)
  `WF_COVER(BankStall, (bank_waiting & bank_ready_i & ~bank_open) != '0)
  `WF_COVER(SnoopRetriedOnCopy, snp_res_valid_o && snp_res_o.retry)
  `WF_COVER(SnoopConvertsUpg, mshr_conv_valid_o)
  `WF_COVER(DirtyVictim, wb_alloc_valid_o)
  `WF_COVER(UpgradeInstalledInPlace, fill_installed_valid_o && !dop_valid_o)
  `WF_COVER(CorrectedRow, t2_valid_q && m_ce && row_write)
  `WF_COVER(PlruReadSkipped, (bank_read & ~bank_plru_read) != '0)
  `WF_COVER(SnoopOnVictimBehind,
            snp_res_valid_o && snp_res_o.retry && !bypassed && (m_wb_hit & ~t2_wb_match_q) != '0)

endmodule
