// Framing, sequence numbers and short and long records

class szp_test_framing_errors extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // A record that fails framing carries a wrong sequence number as well
  function order_rec_t stray(order_rec_t rec);
    env.clients[0].next_seq--;
    rec.seq_num = rec.seq_num + 1000;
    return rec;
  endfunction

  function order_rec_t good(int account = 0);
    u64_t coid;
    return env.clients[0].new_order(account, env.instrument_id(0), 0, 10, 1000, coid);
  endfunction

  function void send_packet(szp_tb_packet packet);
    env.order_drivers[0].send(packet);
  endfunction

  task run();
    szp_tb_packet packet;
    order_rec_t rec;
    szp_txn txn;
    venue_off();
    bring_up(4, 4);

    step("valid record followed by 1-beat and 5-beat records");
    for (int round = 0; round < 4; round++) begin
      send_packet(szp_tb_packet::from_image(good()));
      send_packet(szp_tb_packet::from_image(stray(good()), 1));
      send_packet(szp_tb_packet::from_image(stray(good()), 5));
      send_packet(szp_tb_packet::from_image(good()));
    end
    env.wait_quiet();

    step("runs of short records");
    for (int round = 0; round < 6; round++) begin
      send_packet(szp_tb_packet::from_image(stray(good()), 1 + round % 5));
    end
    send_packet(szp_tb_packet::from_image(good()));
    env.wait_quiet();

    step("long records");
    send_packet(szp_tb_packet::from_image(stray(good()), 7));
    send_packet(szp_tb_packet::from_image(good()));
    send_packet(szp_tb_packet::from_image(stray(good()), 12));
    send_packet(szp_tb_packet::from_image(stray(good()), 2));
    send_packet(szp_tb_packet::from_image(good()));
    env.wait_quiet();

    step("tkeep, type and session");
    for (int beat = 0; beat < RECORD_BEATS; beat++) begin
      packet = szp_tb_packet::from_image(stray(good()));
      packet.keep[beat] = beat == 0 ? 8'h00 : 8'hFE;
      send_packet(packet);
    end
    rec = stray(good());
    rec.msg_type = 8'h05;
    send_packet(szp_tb_packet::from_image(rec));
    rec = stray(good());
    rec.msg_type = TYPE_REJECT | TYPE_NEW;
    send_packet(szp_tb_packet::from_image(rec));
    rec = stray(good());
    rec.msg_type = 8'h00;
    send_packet(szp_tb_packet::from_image(rec));
    rec = stray(good());
    rec.session = 8'd7;
    send_packet(szp_tb_packet::from_image(rec));
    rec = stray(good());
    rec.session = 8'd7;
    rec.msg_type = 8'h09;
    send_packet(szp_tb_packet::from_image(rec));
    packet = szp_tb_packet::from_image(stray(good()), 3);
    packet.keep[1] = 8'h0F;
    send_packet(packet);
    send_packet(szp_tb_packet::from_image(good()));
    env.wait_quiet();

    step("sequence numbers");
    rec = good();
    rec.seq_num = rec.seq_num + 1;
    env.clients[0].next_seq--;
    expect_order(0, rec, REASON_SEQUENCE, "sequence ahead", txn);
    rec = good();
    rec.seq_num = rec.seq_num - 1;
    env.clients[0].next_seq--;
    expect_order(0, rec, REASON_SEQUENCE, "sequence repeated", txn);
    expect_order(0, good(), REASON_NONE, "expected sequence", txn);
    rec = good();
    rec.seq_num = rec.seq_num + 3;
    rec.side = 9;
    env.clients[0].next_seq--;
    expect_order(0, rec, REASON_SEQUENCE, "sequence before field", txn);
    rec = good();
    rec.side = 9;
    expect_order(0, rec, REASON_BAD_FIELD, "bad field advances the sequence", txn);
    expect_order(0, good(), REASON_NONE, "sequence after a bad field", txn);

    step("back-to-back valid and malformed mix");
    for (int index = 0; index < 60; index++) begin
      case ($urandom_range(
          5
      ))
        0: send_packet(szp_tb_packet::from_image(stray(good()), 1 + $urandom_range(4)));
        1: send_packet(szp_tb_packet::from_image(stray(good()), 7 + $urandom_range(3)));
        2: begin
          packet = szp_tb_packet::from_image(stray(good()));
          packet.keep[$urandom_range(5)] = 8'($urandom_range(254));
          send_packet(packet);
        end
        default: send_packet(szp_tb_packet::from_image(good($urandom_range(3))));
      endcase
    end
    env.wait_quiet();
    env.finish_checks();
  endtask
endclass
