// Stream records as seen at the ports

class szp_txn;
  kind_e kind;
  int session;
  int id;

  // Beats as accepted, then the first six padded with zeros
  logic [63:0] beats[$];
  logic [7:0] keeps[$];
  logic [RECORD_W-1:0] image;

  longint first_cycle;
  longint done_cycle;
  longint slot;
  bit long_record;

  // Model verdicts
  int frame_reason;
  u64_t epoch;
  bit processed;

  // Observed decision
  bit decided;
  bit on_reject_port;
  logic [RECORD_W-1:0] out_image;
  longint out_first_cycle;
  longint out_last_cycle;
  bit obstructed;

  function new(kind_e kind, int session, int id);
    this.kind = kind;
    this.session = session;
    this.id = id;
  endfunction

  // Pad the beats into the record image
  function void build_image();
    image = '0;
    for (int beat = 0; beat < RECORD_BEATS && beat < beats.size(); beat++) begin
      image[64*beat+:64] = beats[beat];
    end
  endfunction

  function order_rec_t order();
    return order_rec_t'(image);
  endfunction

  function exec_rec_t exec();
    return exec_rec_t'(image);
  endfunction

  function ref_rec_t reference();
    return ref_rec_t'(image[REF_W-1:0]);
  endfunction

  function string describe();
    order_rec_t rec;
    exec_rec_t  report;
    ref_rec_t   update;
    case (kind)
      KIND_ORDER: begin
        rec = order();
        return $sformatf(
            "order #%0d s%0d T=%0d type=%02h seq=%0d coid=%0d acct=%0d instr=%0d side=%0d qty=%0d price=%0d",
            id,
            session,
            done_cycle,
            rec.msg_type,
            rec.seq_num,
            rec.coid,
            rec.account,
            rec.instrument,
            rec.side,
            rec.quantity,
            $signed(
                rec.price
            )
        );
      end
      KIND_EXEC: begin
        report = exec();
        return $sformatf(
            "report #%0d s%0d T=%0d type=%02h seq=%0d coid=%0d acct=%0d instr=%0d handle=%0d gen=%0d qty=%0d price=%0d",
            id,
            session,
            done_cycle,
            report.msg_type,
            report.seq_num,
            report.coid,
            report.account,
            report.instrument,
            report.handle,
            report.generation,
            report.last_qty,
            $signed(
                report.last_price
            )
        );
      end
      default: begin
        update = reference();
        return $sformatf(
            "reference #%0d T=%0d index=%0d flags=%02h price=%0d",
            id,
            done_cycle,
            update.instrument_index,
            update.flags,
            $signed(
                update.price
            )
        );
      end
    endcase
  endfunction
endclass
