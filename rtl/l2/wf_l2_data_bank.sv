// One bank of the L2 data array with its queue of data ops.
`include "wf_assert.svh"

module wf_l2_data_bank
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
#(
    parameter  int unsigned QueueDepth = 6,
    parameter  int unsigned InFlight   = 3,                      // ops in T0 to T2
    localparam int unsigned BankAddrW  = L2RowW + L2WayW + 1,
    localparam int unsigned CountW     = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // DATA OPS
    input  logic dop_valid_i,
    input  dop_t dop_i,
    output logic ready_o,

    // HEAD
    output logic head_valid_o,
    output dop_t head_o,
    output logic head_beat_o,
    input  logic grant_i,       // one access of the head op starts
    input  logic read_i,        // and it reads this bank

    // WRITE
    input logic                        write_i,
    input logic        [BankAddrW-1:0] write_addr_i,
    input data_t                       write_data_i,
    input beat_check_t                 write_check_i,

    // READ DATA
    output data_t       read_data_o,  // zero unless read in the cycle before
    output beat_check_t read_check_o
);

  localparam int unsigned BankBeats = ArrayBeats / L2Banks;

  // QUEUE
  logic              queue_ready;
  logic              pop;
  logic              last;
  logic              beat_q;
  logic [CountW-1:0] count_q;

  wf_fifo #(
      .Width($bits(dop_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dop_valid_i),
      .in_ready_o (queue_ready),
      .in_data_i  (dop_i),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop),
      .out_data_o (head_o)
  );

  // A LOAD or STORE is one access to its half; every other op is two accesses, beat 0 first.
  assign last = (head_o.kind inside {DOP_LOAD, DOP_STORE}) || beat_q;
  assign head_beat_o = (head_o.kind inside {DOP_LOAD, DOP_STORE}) ? head_o.half : beat_q;
  assign pop = grant_i && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= 1'b0;
      count_q <= '0;
    end else begin
      if (grant_i) begin
        beat_q <= !last;
      end
      if (dop_valid_i != pop) begin
        count_q <= dop_valid_i ? count_q + CountW'(1'b1) : count_q - CountW'(1'b1);
      end
    end
  end

  // Every op that the tag pipeline has past T0 may still arrive, so the last InFlight entries
  // are kept for them.
  assign ready_o = (32'(count_q) + InFlight <= QueueDepth);

  // ARRAY
  logic                 ram_en;
  logic [BankAddrW-1:0] ram_addr;

  assign ram_en   = read_i || write_i;
  assign ram_addr = write_i ? write_addr_i : {l2_set_row(head_o.set), head_o.way, head_beat_o};

  wf_ram_1p #(
      .Depth(BankBeats),
      .Width(DataW)
  ) u_data_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(write_data_i),
      .rdata_o(read_data_o)
  );

  wf_ram_1p #(
      .Depth(BankBeats),
      .Width(BeatCheckW)
  ) u_check_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(write_check_i),
      .rdata_o(read_check_o)
  );

  // ASSERTIONS
  `WF_ASSERT_NEVER(QueueOverrun_A, dop_valid_i && !queue_ready)
  `WF_ASSERT_IMPLIES(
      DopKind_A, dop_valid_i,
      dop_i.kind inside {DOP_LOAD, DOP_STORE, DOP_FWD, DOP_BINV, DOP_VICTIM, DOP_FILL})
  `WF_ASSERT_IMPLIES(GrantHead_A, grant_i, head_valid_o)
  `WF_ASSERT_IMPLIES(ReadGranted_A, read_i, grant_i)
  `WF_ASSERT_NEVER(ReadWhileWrite_A, read_i && write_i)
  `WF_ASSERT_IMPLIES(CountMatches_A, count_q == '0, !head_valid_o)
  `WF_ASSERT(CountRange_A, 32'(count_q) <= QueueDepth)
  `WF_ASSERT_KNOWN(DopValidKnown_A, dop_valid_i)
  `WF_ASSERT_KNOWN(GrantKnown_A, grant_i)
  `WF_COVER(SecondBeat_C, grant_i && beat_q)
  `WF_COVER(QueueFull_C, !ready_o && dop_valid_i)

endmodule
