// Backpressure, reset and reference prices under traffic

// Random stalls on both decision streams
class szp_test_egress_backpressure extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 4000;
    void'($value$plusargs("records=%d", records));
    bring_up(16, 16);
    env.forward_sinks[0].ready_percent = 60;
    env.forward_sinks[0].stall_burst = 24;
    env.reject_sinks[0].ready_percent = 50;
    env.reject_sinks[0].stall_burst = 40;
    env.clients[0].bad_field_percent = 10;
    env.clients[0].duplicate_percent = 10;
    step($sformatf("%0d records with stalled sinks", records));
    env.random_traffic(1, records);
    env.wait_quiet();
    env.forward_sinks[0].ready_percent = 100;
    env.reject_sinks[0].ready_percent  = 100;
    expect_reached(env.board.stalled_count > 0, "decisions held by a stalled sink");
    env.finish_checks();
  endtask
endclass

// Reset in mid-traffic, then an access on every port in the first cycle after it
class szp_test_reset_mid_traffic extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // A record that the block must reject for its length whatever its tables hold
  function szp_tb_packet short_record();
    order_rec_t rec = szp_tb_records::order(TYPE_NEW, 0, 999, 1, 0, 0, 0, 1, 100);
    return szp_tb_packet::from_image(rec, 1);
  endfunction

  task run();
    logic [31:0] value;
    longint read_cycle;
    szp_tb_packet exec_packet;
    szp_tb_packet reference_packet;
    exec_rec_t report;
    ref_rec_t update;
    bring_up(16, 16);

    for (int round = 0; round < 3; round++) begin
      step($sformatf("traffic, then reset %0d", round));
      for (int index = 0; index < 300 + 97 * round; index++) begin
        env.clients[0].send(env.clients[0].random_record());
        while (env.order_drivers[0].queue.size() > 2) env.wait_cycles(1);
      end
      env.wait_cycles(3 + round);
      env.reset_block(2 + round);

      // Every port is offered a transfer in cycle 0
      report = szp_tb_records::report(EXEC_ACK, 0, 999, 1, 0, 0, 0, 0, 0, 0, 0);
      exec_packet = szp_tb_packet::from_image(report, 2);
      update = '0;
      update.msg_type = TYPE_REFERENCE;
      update.instrument_index = 0;
      reference_packet = szp_tb_packet::from_reference(update);
      fork
        env.order_drivers[0].drive(short_record());
        env.exec_drivers[0].drive(exec_packet);
        env.reference_driver.drive(reference_packet);
        begin
          env.axil.read(REG_ID, value);
          read_cycle = env.cycle;
        end
      join
      step($sformatf(
           "first transfers: s_ord %0d, s_exe %0d, s_ref %0d, AXI4-Lite read data %0d",
           env.order_inputs[0].ready_cycle,
           env.exec_inputs[0].ready_cycle,
           env.reference_input.ready_cycle,
           read_cycle
           ));
      if (value != ID_VALUE)
        szp_tb_log::error($sformatf("first read after reset returned %08h", value));
      if (env.order_inputs[0].ready_cycle != env.exec_inputs[0].ready_cycle ||
          env.order_inputs[0].ready_cycle != env.reference_input.ready_cycle ||
          env.order_inputs[0].ready_cycle <= 0) begin
        szp_tb_log::error("streams became ready in different cycles after reset");
      end
      env.wait_quiet();
      env.setup_basic(16, 16);
    end
    step("traffic after the last reset");
    env.random_traffic(1, 1000);
    env.finish_checks();
  endtask
endclass

// Reference updates racing the orders that use them
class szp_test_reference_prices extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 3000;
    szp_instrument_entry entry;
    bit done = 0;
    szp_tb_packet packet;
    ref_rec_t update;
    void'($value$plusargs("records=%d", records));
    bring_up(8, 4);
    env.stage_global(32'd20000);
    for (int index = 0; index < 4; index++) begin
      entry = env.open_instrument();
      entry.needs_reference = 1;
      entry.collar_bps = 16'(500 + 500 * index);
      env.stage_instrument(index, entry);
    end
    env.commit_and_settle();
    env.clients[0].price_low  = 900;
    env.clients[0].price_high = 1100;

    step("orders with no reference yet");
    env.random_traffic(1, 50);
    env.wait_quiet();

    step($sformatf("%0d records while references move", records));
    fork
      begin
        env.random_traffic(1, records);
        done = 1;
      end
      begin
        while (!done) begin
          int index = $urandom_range(3);
          case ($urandom_range(
              19
          ))
            0: env.send_reference(index, 0, 1);
            1: env.send_reference(env.num_instruments + index, 1000);
            2: begin
              update = '0;
              update.msg_type = 8'h31;
              update.instrument_index = 32'(index);
              update.price = 1;
              env.reference_driver.send(szp_tb_packet::from_reference(update));
            end
            3: begin
              update = '0;
              update.msg_type = TYPE_REFERENCE;
              update.instrument_index = 32'(index);
              update.price = 1;
              packet = szp_tb_packet::from_reference(update);
              packet.keep[1] = 8'h0F;
              env.reference_driver.send(packet);
            end
            default: env.send_reference(index, 950 + 10 * longint'($urandom_range(10)));
          endcase
          env.wait_cycles(int'($urandom_range(40)));
        end
      end
    join
    env.wait_quiet();
    step("let the references go stale");
    env.wait_cycles(9000);
    env.random_traffic(1, 100);
    env.finish_checks();
  endtask
endclass
