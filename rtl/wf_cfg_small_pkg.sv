// Sizes of the small build: 16 agents, 8K-entry 8-way filter, 32 trackers.
package wf_cfg_pkg;

  localparam bit LargeBuild = 1'b0;

  // AGENTS AND FILTER
  localparam int unsigned NumAgents = 16;
  localparam int unsigned SfWays = 8;
  localparam int unsigned SfSets = 1024;

  // TRACKERS
  localparam int unsigned NumTrk = 32;
  localparam int unsigned NumHoffTrk = 1;
  localparam int unsigned NumBinvTrk = 4;
  localparam int unsigned NumRcvTrk = 1;
  localparam int unsigned NumCw = 8;
  localparam int unsigned WaitDepth = 8;

  // DATA PATH
  localparam int unsigned WbDepth = 8;

  // CREDITS
  localparam int unsigned ReqReadCredits = 16;
  localparam int unsigned ReqWbCredits = 8;
  localparam int unsigned DatInCredits = 8;

endpackage
