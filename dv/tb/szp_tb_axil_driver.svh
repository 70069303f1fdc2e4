// AXI4-Lite master

class szp_tb_axil_driver;
  virtual szp_tb_axil_if.master vif;
  bit lock;
  bit aborted;
  logic [1:0] last_response;
  logic [1:0] expected_response;
  logic [3:0] strobe;
  szp_model_registers registers;
  szp_tb_command_monitor commands;

  function new(virtual szp_tb_axil_if.master vif);
    this.vif = vif;
    expected_response = 2'b00;
    strobe = 4'hF;
  endfunction

  function void idle_outputs();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.arvalid <= 0;
    vif.bready  <= 0;
    vif.rready  <= 0;
    vif.awaddr  <= '0;
    vif.araddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
  endfunction

  task acquire();
    while (lock) @(posedge vif.clk);
    lock = 1;
  endtask

  // Write one register and report the cycle of the data handshake
  task write(logic [15:0] address, logic [31:0] data, output longint data_cycle);
    bit address_done = 0;
    bit data_done = 0;
    longint accepted = -1;
    acquire();
    aborted = 0;
    data_cycle = -1;
    vif.awvalid <= 1;
    vif.awaddr  <= address;
    vif.wvalid  <= 1;
    vif.wdata   <= data;
    vif.wstrb   <= strobe;
    vif.bready  <= 1;
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (vif.rst) begin
        abort();
        return;
      end
      if (!address_done && vif.awready) begin
        address_done = 1;
        accepted = vif.cycle;
        vif.awvalid <= 0;
      end
      if (!data_done && vif.wready) begin
        data_done  = 1;
        data_cycle = vif.cycle;
        vif.wvalid <= 0;
      end
    end
    while (!vif.bvalid) begin
      @(posedge vif.clk);
      if (vif.rst) begin
        abort();
        return;
      end
      if (vif.bvalid) break;
    end
    last_response = vif.bresp;
    if (vif.bresp === 2'b00 && commands != null)
      commands.written(address, data_cycle > accepted ? data_cycle : accepted);
    if (vif.bresp !== expected_response) begin
      szp_tb_log::error(
          $sformatf(
          "axil: write of %04h answered %0d, expected %0d", address, vif.bresp, expected_response));
    end
    vif.bready <= 0;
    lock = 0;
  endtask

  task read(logic [15:0] address, output logic [31:0] data);
    longint deadline;
    longint accepted;
    acquire();
    aborted = 0;
    data = '0;

    // Hold a status poll back to its command's bound when the next poll would land past it
    deadline = commands == null ? -1 : commands.poll_deadline(address);
    if (deadline >= 0) begin
      while (vif.cycle + 1 < deadline &&
             vif.cycle + 1 + szp_tb_command_monitor::POLL_ALIGN > deadline) begin
        @(posedge vif.clk);
        if (vif.rst) begin
          abort();
          return;
        end
      end
    end

    vif.arvalid <= 1;
    vif.araddr  <= address;
    vif.rready  <= 1;
    do begin
      @(posedge vif.clk);
      if (vif.rst) begin
        abort();
        return;
      end
    end while (!vif.arready);
    accepted = vif.cycle;
    vif.arvalid <= 0;
    while (!vif.rvalid) begin
      @(posedge vif.clk);
      if (vif.rst) begin
        abort();
        return;
      end
      if (vif.rvalid) break;
    end
    data = vif.rdata;
    last_response = vif.rresp;
    if (vif.rresp === 2'b00 && commands != null) commands.polled(address, accepted, data[0]);
    if (vif.rresp !== expected_response) begin
      szp_tb_log::error(
          $sformatf(
          "axil: read of %04h answered %0d, expected %0d", address, vif.rresp, expected_response));
    end

    // Check the read data that the register map fixes
    if (vif.rresp === 2'b00 && registers != null) begin
      string mismatch = registers.check_read(address, data);
      if (mismatch != "") szp_tb_log::error({"axil: ", mismatch});
    end
    vif.rready <= 0;
    lock = 0;
  endtask

  function void abort();
    idle_outputs();
    aborted = 1;
    lock = 0;
  endfunction
endclass
