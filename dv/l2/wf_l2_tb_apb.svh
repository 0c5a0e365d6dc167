  // APB DRIVER
  // Setup and access phases start at a falling edge, so the L2 sees them at the next rising one.
  localparam int ApbTimeout = 64;

  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                            output logic err, input logic [ApbDataW/8-1:0] strb = '1);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    pstrb = write ? strb : '0;
    pprot = '0;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    #1;
    while (pready !== 1'b1) begin
      waited++;
      if (waited > ApbTimeout + 4 * L2RowsPerBank) begin
        $display("ERROR APB access to %h got no PREADY", addr);
        env.failed = 1;
        break;
      end
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] unused;
    logic err;
    apb_access(1'b1, addr, data, unused, err);
    if (err) begin
      $display("ERROR APB write to %h answered PSLVERR", addr);
      env.failed = 1;
    end
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    logic err;
    apb_access(1'b0, addr, '0, data, err);
    if (err) begin
      $display("ERROR APB read of %h answered PSLVERR", addr);
      env.failed = 1;
    end
  endtask

  task automatic apb_expect(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] mask,
                            input logic [ApbDataW-1:0] expected, input string what);
    logic [ApbDataW-1:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $display("ERROR %s: register %h reads %h, expected %h under mask %h", what, addr, data,
               expected, mask);
      env.failed = 1;
    end
  endtask
