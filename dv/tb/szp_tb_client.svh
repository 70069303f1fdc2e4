// Client session: order records on s_ord

class szp_tb_sent_order;
  u64_t coid;
  int account;
  u64_t instrument;
  int side;
  longint quantity;
  longint price;
  longint cycle;
endclass

class szp_tb_client;
  int session;
  szp_tb_stream_driver driver;
  szp_gate_model model;
  u64_t next_seq;
  u64_t next_coid;
  szp_tb_sent_order sent[$];

  // Random traffic settings
  int accounts[$];
  u64_t instruments[$];
  longint tick;
  longint price_low;
  longint price_high;
  longint quantity_max;
  int cancel_percent;
  int replace_percent;
  int duplicate_percent;
  int bad_field_percent;
  int stale_target_percent;

  function new(int session, szp_tb_stream_driver driver, szp_gate_model model);
    this.session = session;
    this.driver = driver;
    this.model = model;
    tick = 100;
    price_low = 1000;
    price_high = 2000;
    quantity_max = 100;
    cancel_percent = 15;
    replace_percent = 15;
    duplicate_percent = 2;
    bad_field_percent = 1;
    stale_target_percent = 5;
    reset();
  endfunction

  function void reset();
    next_seq  = 1;
    next_coid = 1 + (u64_t'(session) << 40);
    sent.delete();
  endfunction

  // Send one record, optionally with idle cycles inside it
  function void send(order_rec_t rec, int gap = 0, longint done_cycle = -1, int bubble_percent = 0);
    szp_tb_packet packet = szp_tb_packet::from_image(rec);
    packet.gap = gap;
    packet.done_cycle_target = done_cycle;
    packet.bubble_percent = bubble_percent;
    driver.send(packet);
  endfunction

  function order_rec_t make(logic [7:0] msg_type, u64_t coid, int account, u64_t instrument,
                            int side, longint quantity, longint price);
    order_rec_t rec = szp_tb_records::order(
        msg_type, session, next_seq, coid, account, instrument, side, quantity, price
    );
    next_seq++;
    return rec;
  endfunction

  function order_rec_t new_order(int account, u64_t instrument, int side, longint quantity,
                                 longint price, output u64_t coid);
    szp_tb_sent_order item = new();
    coid = next_coid++;
    item.coid = coid;
    item.account = account;
    item.instrument = instrument;
    item.side = side;
    item.quantity = quantity;
    item.price = price;
    sent.push_back(item);
    if (sent.size() > 4096) void'(sent.pop_front());
    return make(TYPE_NEW, coid, account, instrument, side, quantity, price);
  endfunction

  function order_rec_t cancel_of(szp_tb_sent_order item);
    return make(TYPE_CANCEL, item.coid, item.account, item.instrument, item.side, 0, 0);
  endfunction

  function order_rec_t replace_of(szp_tb_sent_order item, longint quantity, longint price);
    return make(TYPE_REPLACE, item.coid, item.account, item.instrument, item.side, quantity, price);
  endfunction

  function longint random_price();
    longint steps = (price_high - price_low) / tick;
    return price_low + tick * longint'($urandom_range(int'(steps)));
  endfunction

  // Pick a recent order, preferring live ones
  function szp_tb_sent_order pick_target();
    for (int attempt = 0; attempt < 8 && sent.size() > 0; attempt++) begin
      int index = $urandom_range(sent.size() - 1);
      szp_tb_sent_order item = sent[index];
      if (model.live_order(session, item.coid) != null) return item;
      if ($urandom_range(99) < stale_target_percent) return item;
      sent.delete(index);
    end
    return null;
  endfunction

  // One random record
  function order_rec_t random_record();
    int roll = $urandom_range(99);
    szp_tb_sent_order target;
    u64_t coid;
    order_rec_t rec;
    if (roll < cancel_percent + replace_percent) begin
      target = pick_target();
      if (target != null) begin
        if (roll < cancel_percent) return cancel_of(target);
        rec = replace_of(target, 1 + longint'($urandom_range(int'(quantity_max) - 1)),
                         random_price());
        target.quantity = rec.quantity;
        return rec;
      end
    end
    rec = new_order(
        accounts[$urandom_range(
            accounts.size()-1
        )],
        instruments[$urandom_range(
            instruments.size()-1
        )],
        int'($urandom_range(
            1
        )),
        1 + longint'($urandom_range(
            int'(quantity_max) - 1
        )),
        random_price(),
        coid
    );
    if ($urandom_range(99) < duplicate_percent && sent.size() > 1) begin
      rec.coid = sent[$urandom_range(sent.size()-2)].coid;
      void'(sent.pop_back());
    end
    if ($urandom_range(99) < bad_field_percent) begin
      case ($urandom_range(
          2
      ))
        0: rec.side = 8'd2 + 8'($urandom_range(200));
        1: rec.tif = 8'd4 + 8'($urandom_range(200));
        default: rec.quantity = 0;
      endcase
      void'(sent.pop_back());
    end
    return rec;
  endfunction
endclass
