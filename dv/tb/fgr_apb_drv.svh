class fgr_apb_drv;
  virtual fgr_apb_if vif;
  int                errors;
  int                timeout = 2000;   // clocks of PREADY low before a hang is declared

  function new(virtual fgr_apb_if vif_in);
    vif    = vif_in;
    errors = 0;
  endfunction

  task idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  // One transfer: setup phase, then access until PREADY.
  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                output bit slverr);
    int wait_count;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'h0;
    vif.pstrb   <= write ? 4'hF : 4'h0;
    vif.pprot   <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    wait_count = 0;
    do begin
      @(posedge vif.clk);
      wait_count++;
      if (wait_count > timeout) begin
        $display("RESULT FAIL apb: no PREADY at 0x%03h after %0d clocks", addr, timeout);
        $finish;
      end
    end while (vif.pready !== 1'b1);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if (!write && $isunknown(rdata)) begin
      $display("RESULT FAIL apb: read of 0x%03h returned X", addr);
      errors++;
    end
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task write(logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
    logic [31:0] rdata;
    bit          slverr;
    transfer(1, addr, data, rdata, slverr);
    if (slverr !== expect_err) begin
      $display("RESULT FAIL apb: write 0x%08h to 0x%03h gave PSLVERR %0b, expected %0b", data, addr,
               slverr, expect_err);
      errors++;
    end
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit slverr;
    transfer(0, addr, 32'h0, data, slverr);
    if (slverr !== expect_err) begin
      $display("RESULT FAIL apb: read of 0x%03h gave PSLVERR %0b, expected %0b", addr, slverr,
               expect_err);
      errors++;
    end
  endtask

  // Write and report PSLVERR without judging it.
  task try_write(logic [11:0] addr, logic [31:0] data, output bit slverr);
    logic [31:0] rdata;
    transfer(1, addr, data, rdata, slverr);
  endtask
endclass
