// APB driver for one tile register block

class mar_apb_driver;
  virtual mar_apb_if vif;
  int tile;
  semaphore busy;

  function new(int tile, virtual mar_apb_if vif);
    this.tile = tile;
    this.vif = vif;
    busy = new(1);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
  endfunction

  task access(bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe,
              output bit [31:0] rdata, output bit error);
    int wait_cycles = 0;
    busy.get();

    // Present the setup phase
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strobe : 4'b0;

    // Hold the access phase until PREADY
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      wait_cycles++;
    end while (!vif.pready && wait_cycles < 64);
    if (!vif.pready)
      mar_log::error($sformatf("tile %0d APB 0x%03h: PREADY low for 64 cycles", tile, address));
    rdata = vif.prdata;
    error = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy.put();
  endtask

  task write(bit [11:0] address, bit [31:0] data, output bit error, input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    access(1, address, data, strobe, unused, error);
  endtask

  task read(bit [11:0] address, output bit [31:0] data, output bit error);
    access(0, address, 0, 0, data, error);
  endtask
endclass
