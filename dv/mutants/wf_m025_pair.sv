// Read path and one tracker entry, joined by the read-done and read-poison flags of a chosen tracker.
module wf_m025_pair
  import wf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input trk_t trk_i
);

  trk_mask_t rd_done;
  trk_mask_t rd_poison;

  // Every other port is left open and made a port of the pair by the proof script.
  wf_mem_read u_mem_read (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_done_o  (rd_done),
      .rd_poison_o(rd_poison)
  );

  wf_trk_entry u_entry (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_done_i  (rd_done[trk_i]),
      .rd_poison_i(rd_poison[trk_i])
  );

endmodule
