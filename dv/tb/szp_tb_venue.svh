// Venue model: execution reports on s_exe

class szp_tb_venue_order;
  int handle;
  int generation;
  u64_t coid;
  int account;
  u64_t instrument;
  int side;
  longint quantity;
  longint filled;
  longint price;
  longint new_quantity;
  longint new_price;
  bit replace_pending;
  bit done;
  longint done_cycle;
endclass

typedef enum int {
  VENUE_ACK,
  VENUE_FILL,
  VENUE_FILL_ALL,
  VENUE_REJECT,
  VENUE_UNSOLICITED_CANCEL,
  VENUE_CANCEL_ANSWER,
  VENUE_REPLACE_ANSWER
} venue_action_e;

class szp_tb_venue_action;
  longint due;
  venue_action_e kind;
  szp_tb_venue_order order;
endclass

class szp_tb_venue;
  int session;
  szp_tb_stream_driver driver;
  u64_t next_seq;
  szp_tb_venue_order book[int];
  szp_tb_venue_action actions[$];
  bit enabled;
  int reports;

  // Behaviour
  int reject_percent;
  int fill_percent;
  int partial_percent;
  int unsolicited_percent;
  int cancel_reject_percent;
  int replace_reject_percent;
  int late_fill_percent;
  int overfill_percent;
  int delay_min;
  int delay_max;

  function new(int session, szp_tb_stream_driver driver);
    this.session = session;
    this.driver = driver;
    enabled = 1;
    reject_percent = 5;
    fill_percent = 60;
    partial_percent = 50;
    unsolicited_percent = 5;
    cancel_reject_percent = 10;
    replace_reject_percent = 20;
    late_fill_percent = 3;
    overfill_percent = 1;
    delay_min = 4;
    delay_max = 200;
    reset();
  endfunction

  function void reset();
    next_seq = 1;
    book.delete();
    actions.delete();
  endfunction

  function bit idle();
    return actions.size() == 0;
  endfunction

  function longint delay();
    return delay_min + longint'($urandom_range(delay_max - delay_min));
  endfunction

  function void schedule(venue_action_e kind, szp_tb_venue_order order, longint due);
    szp_tb_venue_action action = new();
    int position = actions.size();
    action.kind  = kind;
    action.order = order;
    action.due   = due;
    while (position > 0 && actions[position-1].due > due) position--;
    actions.insert(position, action);
  endfunction

  // Orders the gate forwards
  function void forwarded(order_rec_t rec, longint cycle);
    int key = {rec.handle, rec.generation};
    szp_tb_venue_order order;
    if (!enabled) return;
    case (rec.msg_type)
      TYPE_NEW: begin
        order = new();
        order.handle = rec.handle;
        order.generation = rec.generation;
        order.coid = rec.coid;
        order.account = rec.account;
        order.instrument = rec.instrument;
        order.side = rec.side;
        order.quantity = rec.quantity;
        order.price = $signed(rec.price);
        book[key] = order;
        if ($urandom_range(99) < reject_percent) begin
          schedule(VENUE_REJECT, order, cycle + delay());
          return;
        end
        schedule(VENUE_ACK, order, cycle + delay_min);
        if ($urandom_range(99) < fill_percent) begin
          longint due = cycle + delay();
          while ($urandom_range(
              99
          ) < partial_percent) begin
            schedule(VENUE_FILL, order, due);
            due += delay();
          end
          schedule(VENUE_FILL_ALL, order, due);
        end else if ($urandom_range(99) < unsolicited_percent) begin
          schedule(VENUE_UNSOLICITED_CANCEL, order, cycle + delay());
        end
      end
      TYPE_CANCEL: begin
        if (book.exists(key)) schedule(VENUE_CANCEL_ANSWER, book[key], cycle + delay());
      end
      TYPE_REPLACE: begin
        if (book.exists(key)) begin
          book[key].new_quantity = rec.quantity;
          book[key].new_price = $signed(rec.price);
          book[key].replace_pending = 1;
          schedule(VENUE_REPLACE_ANSWER, book[key], cycle + delay());
        end
      end
      default: ;
    endcase
  endfunction

  function void report(logic [7:0] msg_type, szp_tb_venue_order order, longint quantity,
                       longint price);
    exec_rec_t rec = szp_tb_records::report(
        msg_type,
        session,
        next_seq++,
        order.coid,
        order.account,
        order.instrument,
        order.side,
        order.handle,
        order.generation,
        quantity,
        price
    );
    driver.send(szp_tb_packet::from_image(rec));
    reports++;
  endfunction

  function void finish(szp_tb_venue_order order, longint cycle);
    order.done = 1;
    order.done_cycle = cycle;
  endfunction

  // Send every report that is due
  function void tick(longint cycle);
    while (actions.size() > 0 && actions[0].due <= cycle) begin
      szp_tb_venue_action action = actions.pop_front();
      szp_tb_venue_order order = action.order;
      longint leaves = order.quantity - order.filled;
      case (action.kind)
        VENUE_ACK: if (!order.done) report(EXEC_ACK, order, 0, 0);
        VENUE_REJECT: begin
          if (!order.done) begin
            report(EXEC_REJECTED, order, 0, 0);
            finish(order, cycle);
          end
        end
        VENUE_FILL, VENUE_FILL_ALL: begin
          if (!order.done && leaves > 0) begin
            longint quantity = leaves;
            if (action.kind == VENUE_FILL && leaves > 1 && $urandom_range(
                    99
                ) < partial_percent) begin
              quantity = 1 + longint'($urandom_range(int'(leaves) - 2));
            end
            if ($urandom_range(99) < overfill_percent)
              quantity = leaves + 1 + longint'($urandom_range(9));
            order.filled += quantity;
            report(quantity >= leaves ? EXEC_FILL : EXEC_PARTIAL_FILL, order, quantity,
                   order.price);
            if (order.filled >= order.quantity && !order.replace_pending) finish(order, cycle);
          end else if (order.done && $urandom_range(99) < late_fill_percent) begin
            report(EXEC_FILL, order, 1 + longint'($urandom_range(9)), order.price);
          end
        end
        VENUE_UNSOLICITED_CANCEL: begin
          if (!order.done) begin
            report(EXEC_CANCELLED, order, 0, 0);
            finish(order, cycle);
          end
        end
        VENUE_CANCEL_ANSWER: begin
          if (order.done || $urandom_range(99) < cancel_reject_percent) begin
            report(EXEC_CANCEL_REJECTED, order, 0, 0);
          end else begin
            report(EXEC_CANCELLED, order, 0, 0);
            finish(order, cycle);
            if ($urandom_range(99) < late_fill_percent)
              schedule(VENUE_FILL, order, cycle + delay());
          end
        end
        VENUE_REPLACE_ANSWER: begin
          if (order.done || $urandom_range(99) < replace_reject_percent) begin
            report(EXEC_REPLACE_REJECTED, order, 0, 0);
            order.replace_pending = 0;
            if (!order.done && order.filled >= order.quantity) finish(order, cycle);
          end else begin
            report(EXEC_REPLACED, order, 0, 0);
            order.quantity = order.new_quantity;
            order.price = order.new_price;
            order.replace_pending = 0;
            if (order.filled >= order.quantity) finish(order, cycle);
            else if ($urandom_range(99) < fill_percent)
              schedule(VENUE_FILL_ALL, order, cycle + delay());
          end
        end
        default:   ;
      endcase
    end
  endfunction

  // Give some open orders of an account (or of every account when negative) a fill, a partial
  // fill, a reject or an unsolicited cancel at a random cycle of a window
  function int answer_within(int account, longint from, longint span, int percent);
    int count = 0;
    foreach (book[key]) begin
      szp_tb_venue_order order = book[key];
      venue_action_e kind;
      if (order.done || (account >= 0 && order.account != account)) continue;
      if ($urandom_range(99) >= percent) continue;
      case ($urandom_range(
          4
      ))
        0, 1: kind = VENUE_FILL;
        2: kind = VENUE_FILL_ALL;
        3: kind = VENUE_REJECT;
        default: kind = VENUE_UNSOLICITED_CANCEL;
      endcase
      schedule(kind, order, from + longint'($urandom_range(int'(span))));
      count++;
    end
    return count;
  endfunction

  // Drop finished orders that no late fill will need
  function void prune(longint cycle);
    int stale[$];
    foreach (book[key])
    if (book[key].done && cycle - book[key].done_cycle > 20000) stale.push_back(key);
    foreach (stale[k]) book.delete(stale[k]);
  endfunction
endclass
