// ============================================================================
// el_apb_driver.svh : APB4 register access driver
// ============================================================================

class el_apb_driver;
  virtual el_apb_if vif;

  int     timeout;
  int     idle_maximum;
  longint accesses;
  longint errors;

  function new(virtual el_apb_if bus);
    this.vif     = bus;
    timeout      = 2000;
    idle_maximum = 2;
    accesses     = 0;
    errors       = 0;
  endfunction

  task automatic reset_outputs();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= 12'($urandom());
    vif.pwdata  <= $urandom();
    vif.pstrb   <= 4'($urandom());
    vif.pprot   <= 3'($urandom());
  endtask

  // One transfer; returns 0 when pready never came.
  local task automatic transfer(bit write, bit [11:0] address, bit [31:0] write_data,
                                bit [3:0] strobe, output bit [31:0] read_data,
                                output bit slverr, output bit done);
    int waited;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= address;
    vif.pwdata  <= write ? write_data : $urandom();
    vif.pstrb   <= write ? strobe : 4'b0000;
    vif.pprot   <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < timeout);
    done      = (vif.pready === 1'b1);
    read_data = vif.prdata;
    slverr    = (vif.pslverr === 1'b1);
    accesses++;
    if (slverr) errors++;
    if (!done)
      el_report::error($sformatf("apb %s %h: no pready in %0d cycles", write ? "write" : "read",
                                 address, timeout));
  endtask

  // Ends a transfer; the simulator may reorder two nonblocking assignments of one time step,
  // so the bus goes idle for at least one cycle before the next setup phase.
  task automatic idle();
    int count = $urandom_range(idle_maximum, 1);
    reset_outputs();
    repeat (count) @(posedge vif.clk);
  endtask

  task automatic write(bit [11:0] address, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    bit        done;
    transfer(1, address, data, 4'b1111, unused, slverr, done);
    idle();
  endtask

  task automatic read(bit [11:0] address, output bit [31:0] data, output bit slverr);
    bit done;
    transfer(0, address, 32'h0, 4'b0000, data, slverr, done);
    idle();
  endtask
endclass
