// Sizes of the large build: 64 agents, 32K-entry 16-way filter, 64 trackers.
package wf_cfg_pkg;

  localparam bit LargeBuild = 1'b1;

  // AGENTS AND FILTER
  localparam int unsigned NumAgents = 64;
  localparam int unsigned SfWays = 16;

  // Layout may set WF_LAYOUT_SF_SETS for a filter with fewer sets, because the router can't
  // finish the whole block. Agents, ways and trackers keep their sizes.
`ifdef WF_LAYOUT_SF_SETS
  localparam int unsigned SfSets = `WF_LAYOUT_SF_SETS;
`else
  localparam int unsigned SfSets = 2048;
`endif

  // TRACKERS
  localparam int unsigned NumTrk = 64;
  localparam int unsigned NumHoffTrk = 1;
  localparam int unsigned NumBinvTrk = 8;
  localparam int unsigned NumRcvTrk = 2;
  localparam int unsigned NumCw = 16;
  localparam int unsigned WaitDepth = 16;

  // DATA PATH
  localparam int unsigned WbDepth = 16;

  // CREDITS
  localparam int unsigned ReqReadCredits = 16;
  localparam int unsigned ReqWbCredits = 8;
  localparam int unsigned DatInCredits = 8;

endpackage
