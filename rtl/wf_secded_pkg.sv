// Hsiao SECDED parity-check columns shared by the filter encoder and decoder.
package wf_secded_pkg;

  localparam int unsigned MaxCheckW = 8;

  // Data bit index takes the index-th odd-weight column of weight three or more, in order of
  // weight and then value, so every column differs from every single-bit check column.
  function automatic logic [MaxCheckW-1:0] secded_column(int unsigned check_w, int unsigned index);
    logic [MaxCheckW-1:0] column;
    int unsigned found;
    column = '0;
    found  = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) begin
            column = MaxCheckW'(value);
          end
          found++;
        end
      end
    end
    return column;
  endfunction

  function automatic int unsigned secded_capacity(int unsigned check_w);
    int unsigned count;
    count = 0;
    for (int unsigned value = 0; value < (1 << check_w); value++) begin
      if ($countones(value) >= 3 && $countones(value) % 2 == 1) begin
        count++;
      end
    end
    return count;
  endfunction

endpackage
