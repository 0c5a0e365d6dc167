// Tree-PLRU over a set: victim among eligible ways, and the bits after touching one way.
`include "wf_assert.svh"

module wf_plru #(
    parameter  int unsigned Ways   = 8,
    localparam int unsigned WayW   = $clog2(Ways),
    localparam int unsigned NodesW = Ways - 1
) (
    input  logic [NodesW-1:0] bits_i,          // node n: 1 sends the victim to the right child
    input  logic [  Ways-1:0] eligible_i,
    output logic              victim_valid_o,
    output logic [  WayW-1:0] victim_o,
    input  logic [  WayW-1:0] touch_i,
    output logic [NodesW-1:0] bits_o
);

  // Node n has children 2n+1 (left, lower ways) and 2n+2 (right); way w is leaf Ways-1+w.
  // The tree vector is split for Verilator, which otherwise settles it in passes and lets the
  // combinational checks below see a half-settled victim.
  logic [2*Ways-2:0] has  /* verilator split_var */;
  logic [NodesW-1:0] go_right;
  logic [  Ways-1:0] pick;

  // SUBTREE ELIGIBILITY
  assign has[2*Ways-2:Ways-1] = eligible_i;

  for (genvar node = 0; node < NodesW; node++) begin : g_node
    assign has[node]      = has[2*node+1] || has[2*node+2];
    assign go_right[node] = has[2*node+2] && (bits_i[node] || !has[2*node+1]);
  end

  // VICTIM
  // Each way checks the turn taken at every node on its path, so no walk is serialized.
  for (genvar way = 0; way < Ways; way++) begin : g_way
    logic [WayW-1:0] on_path;

    for (genvar level = 0; level < WayW; level++) begin : g_level
      localparam int unsigned Node = (1 << level) - 1 + (way >> (WayW - level));
      localparam bit Right = ((way >> (WayW - 1 - level)) & 1) == 1;

      assign on_path[level] = go_right[Node] == Right;
    end

    assign pick[way] = eligible_i[way] && (&on_path);
  end

  always_comb begin
    victim_o = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (pick[way]) begin
        victim_o = victim_o | WayW'(way);
      end
    end
  end

  assign victim_valid_o = has[0];

  // TOUCH
  // The nodes on the touched way's path turn away from it.
  for (genvar node = 0; node < NodesW; node++) begin : g_touch
    localparam int unsigned Level = $clog2(node + 2) - 1;
    localparam int unsigned Index = node + 1 - (1 << Level);

    assign bits_o[node] = (32'(touch_i) >> (WayW - Level) == Index) ?
        !touch_i[WayW-1-Level] : bits_i[node];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Victim over the whole set, by a walk from the root
  function automatic logic [WayW-1:0] walk(logic [NodesW-1:0] bits);
    logic [31:0] node;
    node = '0;
    for (int unsigned level = 0; level < WayW; level++) begin
      node = 2 * node + 1 + 32'(bits[node]);
    end
    return WayW'(node - NodesW);
  endfunction
`endif

  `WF_ASSERT_COMB(VictimWhenEligible, victim_valid_o == (eligible_i != '0))
  `WF_ASSERT_COMB_IMPLIES(VictimEligible, victim_valid_o, eligible_i[victim_o])
  `WF_ASSERT_COMB(OneVictim, (pick & (pick - Ways'(1))) == '0)
  `WF_ASSERT_COMB(TouchedWayNotNext, walk(bits_o) != touch_i)

endmodule
