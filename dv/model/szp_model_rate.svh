// Rate buckets

class szp_model_bucket;
  longint level;
  longint tick;
  int refill;
  int burst;

  function new();
    clear();
  endfunction

  function void clear();
    level = 0;
    tick = 0;
    refill = 0;
    burst = 0;
  endfunction

  // Level a record in the given tick would find, before it takes a token
  function longint level_at(longint now, int new_refill, int new_burst);
    longint full;
    longint ticks;
    longint gained;
    full = longint'(new_burst) << RATE_FRACTION_W;
    if (new_refill != refill || new_burst != burst) return full;
    ticks = now - tick;
    if (new_refill == 0 || ticks <= 0) return level < full ? level : full;

    // Cap the idle time first to keep the product inside 64 bits
    if (ticks > full / longint'(new_refill) + 1) return full;
    gained = level + longint'(new_refill) * ticks;
    return gained < full ? gained : full;
  endfunction

  function bit has_token(longint now, int new_refill, int new_burst);
    return new_burst == 0 || level_at(now, new_refill, new_burst) >= (longint'(1) << RATE_FRACTION_W);
  endfunction

  // Refill, remember the setting and take a token when asked
  // Go through a local, because Verilator clears the member before a call that reads it
  function void draw(longint now, int new_refill, int new_burst, bit take);
    longint refilled;
    refilled = level_at(now, new_refill, new_burst);
    level = refilled;
    tick = now;
    refill = new_refill;
    burst = new_burst;
    if (take && burst != 0) level -= longint'(1) << RATE_FRACTION_W;
  endfunction
endclass

class szp_model_rate;
  szp_model_bucket session_message[MAX_SESSIONS];
  szp_model_bucket session_order[MAX_SESSIONS];
  szp_model_bucket account_message[int];
  szp_model_bucket account_order[int];
  int charged;

  function new();
    foreach (session_message[session]) begin
      session_message[session] = new();
      session_order[session] = new();
    end
    reset();
  endfunction

  function void reset();
    foreach (session_message[session]) begin
      session_message[session].clear();
      session_order[session].clear();
    end
    account_message.delete();
    account_order.delete();
    charged = 0;
  endfunction

  static function longint tick_of(longint cycle);
    return cycle >>> RATE_TICK_SHIFT;
  endfunction

  function szp_model_bucket account_bucket(int account, bit order);
    if (!account_message.exists(account)) begin
      account_message[account] = new();
      account_order[account] = new();
    end
    return order ? account_order[account] : account_message[account];
  endfunction

  // Settings as (refill, burst) for the session and the shared account entry
  static function void settings(logic [LIMIT_ENTRY_W-1:0] session_entry,
                                logic [LIMIT_ENTRY_W-1:0] global_entry, output int values[8]);
    values[0] = int'(session_entry[15:0]);
    values[1] = int'(session_entry[31:16]);
    values[2] = int'(session_entry[47:32]);
    values[3] = int'(session_entry[63:48]);
    values[4] = int'(global_entry[47:32]);
    values[5] = int'(global_entry[63:48]);
    values[6] = int'(global_entry[79:64]);
    values[7] = int'(global_entry[95:80]);
  endfunction

  // Message reason in priority order, or none
  function int message_reason(int session, int account, bit has_account, longint slot,
                              int values[8]);
    longint now = tick_of(slot);
    if (!session_message[session].has_token(now, values[0], values[1]))
      return REASON_SESSION_MSG_RATE;
    if (has_account && !account_bucket(account, 0).has_token(now, values[4], values[5]))
      return REASON_ACCOUNT_MSG_RATE;
    return REASON_NONE;
  endfunction

  function int order_reason(int session, int account, bit has_account, longint slot,
                            int values[8]);
    longint now = tick_of(slot);
    if (!session_order[session].has_token(now, values[2], values[3]))
      return REASON_SESSION_ORDER_RATE;
    if (has_account && !account_bucket(account, 1).has_token(now, values[6], values[7]))
      return REASON_ACCOUNT_ORDER_RATE;
    return REASON_NONE;
  endfunction

  // Charge the buckets of one decided record at its slot
  function void charge(int session, int account, bit has_account, longint slot, int values[8],
                       bit accepted_order);
    longint now = tick_of(slot);
    szp_model_bucket bucket;
    bit take;
    take = session_message[session].has_token(now, values[0], values[1]);
    session_message[session].draw(now, values[0], values[1], take);
    session_order[session].draw(now, values[2], values[3], accepted_order);
    if (has_account) begin
      bucket = account_bucket(account, 0);
      take = bucket.has_token(now, values[4], values[5]);
      bucket.draw(now, values[4], values[5], take);
      account_bucket(account, 1).draw(now, values[6], values[7], accepted_order);
    end
    charged++;
  endfunction
endclass
