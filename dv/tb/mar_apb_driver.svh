// APB driver for one tile register block

// Observer of one transfer, called in the middle of its setup cycle and of each access cycle
virtual class mar_apb_watch;
  pure virtual function void setup_cycle();
  pure virtual function void access_cycle(int index, bit ready);
endclass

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

  // Drive one transfer from the next rising edge, sampling each cycle in its middle, and give
  // up after a number of access cycles with PREADY low
  task transfer(bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe, int limit, mar_apb_watch watch,
                output bit [31:0] rdata, output bit error, output bit completed);
    int waited = 0;
    completed = 0;
    rdata = 0;
    error = 0;
    busy.get();

    // Present the setup phase
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strobe : 4'b0;
    @(negedge vif.clk);
    if (watch != null) watch.setup_cycle();

    // Hold the access phase until PREADY
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(negedge vif.clk);
    while (!completed && waited < limit) begin
      if (watch != null) watch.access_cycle(waited, vif.pready === 1'b1);
      if (vif.pready === 1'b1) begin
        completed = 1;
        rdata = vif.prdata;
        error = vif.pslverr;
      end else begin
        waited++;
        @(negedge vif.clk);
      end
    end
    @(posedge vif.clk);
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy.put();
  endtask

  task access(bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe,
              output bit [31:0] rdata, output bit error);
    bit completed;
    transfer(write, address, wdata, strobe, 64, null, rdata, error, completed);
    if (!completed)
      mar_log::error($sformatf("tile %0d APB 0x%03h: PREADY low for 64 cycles", tile, address));
  endtask

  task write(bit [11:0] address, bit [31:0] data, output bit error, input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    access(1, address, data, strobe, unused, error);
  endtask

  task read(bit [11:0] address, output bit [31:0] data, output bit error);
    access(0, address, 0, 0, data, error);
  endtask
endclass

// Watch a transfer against the mesh reset, as the testbench's copy of the three-stage
// synchronizer sees it. PREADY must stay low in every access cycle in the reset.
class mar_apb_reset_watch extends mar_apb_watch;
  virtual mar_reset_if resets;
  string what;
  bit setup_in_reset;
  bit access_in_reset;
  int ready_in_reset;

  function new(virtual mar_reset_if resets, string what);
    this.resets = resets;
    this.what = what;
  endfunction

  function void setup_cycle();
    setup_in_reset = resets.mesh_domain_rst_n !== 1'b1;
    ready_in_reset = 0;
  endfunction

  function void access_cycle(int index, bit ready);
    bit in_reset = resets.mesh_domain_rst_n !== 1'b1;
    if (index == 0) access_in_reset = in_reset;
    if (ready && in_reset) begin
      ready_in_reset++;
      mar_log::error($sformatf("%s: PREADY 1 in access cycle %0d, in mesh cycle %0d while the register block is in reset",
                               what, index + 1, mar_probe::mesh_cycle));
    end
  endfunction
endclass
