// Records to drive on a stream

class szp_tb_packet;
  logic [63:0] data[$];
  logic [7:0] keep[$];
  bit last[$];
  int gap;
  longint done_cycle_target;
  int bubble_percent;
  int last_hold;

  function new();
    gap = 0;
    done_cycle_target = -1;
    bubble_percent = 0;
    last_hold = 0;
  endfunction

  // Six well-formed beats from a record image
  static function szp_tb_packet from_image(logic [RECORD_W-1:0] image, int beats = RECORD_BEATS);
    szp_tb_packet packet = new();
    for (int beat = 0; beat < beats; beat++) begin
      packet.data.push_back(beat < RECORD_BEATS ? image[64*beat+:64] : 64'h0);
      packet.keep.push_back(8'hFF);
      packet.last.push_back(beat == beats - 1);
    end
    return packet;
  endfunction

  static function szp_tb_packet from_reference(ref_rec_t update);
    szp_tb_packet packet = new();
    logic [REF_W-1:0] image = update;
    for (int beat = 0; beat < REF_BEATS; beat++) begin
      packet.data.push_back(image[64*beat+:64]);
      packet.keep.push_back(8'hFF);
      packet.last.push_back(beat == REF_BEATS - 1);
    end
    return packet;
  endfunction
endclass

// Record builders
class szp_tb_records;
  static function order_rec_t order(logic [7:0] msg_type, int session, u64_t seq, u64_t coid,
                                    int account, u64_t instrument, int side, longint quantity,
                                    longint price, int tif = 0);
    order_rec_t rec = '0;
    rec.msg_type = msg_type;
    rec.session = session[7:0];
    rec.side = side[7:0];
    rec.tif = tif[7:0];
    rec.seq_num = seq[31:0];
    rec.coid = coid;
    rec.price = price;
    rec.quantity = quantity[31:0];
    rec.account = account[15:0];
    rec.instrument = instrument[31:0];
    return rec;
  endfunction

  static function exec_rec_t report(logic [7:0] msg_type, int session, u64_t seq, u64_t coid,
                                    int account, u64_t instrument, int side, int handle,
                                    int generation, longint quantity, longint price);
    exec_rec_t rec = '0;
    rec.msg_type = msg_type;
    rec.session = session[7:0];
    rec.side = side[7:0];
    rec.seq_num = seq[31:0];
    rec.coid = coid;
    rec.last_price = price;
    rec.last_qty = quantity[31:0];
    rec.account = account[15:0];
    rec.instrument = instrument[31:0];
    rec.handle = handle[15:0];
    rec.generation = generation[7:0];
    return rec;
  endfunction
endclass
