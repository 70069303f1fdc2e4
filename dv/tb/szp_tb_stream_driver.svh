// Stream source driver

class szp_tb_stream_driver;
  virtual szp_tb_stream_if.source vif;
  string name;
  szp_tb_packet queue[$];
  int gap_min;
  int gap_max;
  bit active;

  function new(string name, virtual szp_tb_stream_if.source vif);
    this.name = name;
    this.vif  = vif;
    gap_min   = 0;
    gap_max   = 0;
  endfunction

  function void send(szp_tb_packet packet);
    queue.push_back(packet);
  endfunction

  function bit idle();
    return queue.size() == 0 && !active;
  endfunction

  function void flush();
    queue.delete();
  endfunction

  task run();
    vif.tvalid <= 0;
    vif.tlast  <= 0;
    vif.tdata  <= '0;
    vif.tkeep  <= '0;
    @(posedge vif.clk);
    forever begin
      if (vif.rst || queue.size() == 0) begin
        if (vif.rst) queue.delete();
        if (!active) vif.tvalid <= 0;
        @(posedge vif.clk);
        continue;
      end
      drive(queue.pop_front());
    end
  endtask

  // Drive one packet, returning at the edge of its last handshake or at reset
  task drive(szp_tb_packet packet);
    int gap = packet.gap;
    active = 1;
    if (gap_max > 0) gap += gap_min + int'($urandom_range(gap_max - gap_min));
    repeat (gap) begin
      vif.tvalid <= 0;
      @(posedge vif.clk);
      if (vif.rst) begin
        active = 0;
        return;
      end
    end

    // Start so that the last beat lands on the target cycle when the sink is ready
    if (packet.done_cycle_target >= 0) begin
      while (vif.cycle < packet.done_cycle_target - packet.data.size() - packet.last_hold) begin
        vif.tvalid <= 0;
        @(posedge vif.clk);
        if (vif.rst) begin
          active = 0;
          return;
        end
      end
    end

    foreach (packet.data[beat]) begin
      // Hold the last beat back with tvalid low
      if (beat > 0 && beat == packet.data.size() - 1) begin
        repeat (packet.last_hold) begin
          vif.tvalid <= 0;
          @(posedge vif.clk);
          if (vif.rst) begin
            active = 0;
            return;
          end
        end
      end
      if (beat > 0 && packet.bubble_percent > 0 && $urandom_range(99) < packet.bubble_percent) begin
        vif.tvalid <= 0;
        @(posedge vif.clk);
        if (vif.rst) begin
          active = 0;
          return;
        end
      end
      vif.tvalid <= 1;
      vif.tdata  <= packet.data[beat];
      vif.tkeep  <= packet.keep[beat];
      vif.tlast  <= packet.last[beat];
      do begin
        @(posedge vif.clk);
        if (vif.rst) begin
          vif.tvalid <= 0;
          active = 0;
          return;
        end
      end while (!vif.tready);
    end
    vif.tvalid <= 0;
    vif.tlast  <= 0;
    active = 0;
  endtask
endclass
