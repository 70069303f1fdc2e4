-- Slot pipeline of the ledger stage

const
  LEDGER_STAGE: 4;
  LATE_READ_STAGE: 1;
  COMPARE_STAGE: LEDGER_STAGE - 2;
  RETIRED_DEPTH: LEDGER_STAGE - 2;
  COMMIT_DELAY: 8;
  STAGING_HOLD: 2;
  MODULUS: 8;

type
  session_t: 0..1;
  account_t: 0..1;
  combo_t: 0..3;
  quantity_t: 0..2;
  amount_t: 0..MODULUS-1;
  open_t: 0..4;
  sum_t: 0..15;
  limit_t: 0..3;
  epoch_t: -3..2;
  countdown_t: 0..COMMIT_DELAY;

  mode_t: enum { MODE_LEDGER, MODE_EPOCH };
  order_kind_t: enum { ORDER_NONE, ORDER_NEW, ORDER_REPLACE };
  exec_kind_t: enum { EXEC_NONE, EXEC_FILL, EXEC_CANCELLED, EXEC_REPLACED, EXEC_REPLACE_REJECTED };

  -- Order state of a session's handle, as the order table presents it
  order_row_t: record
    gen: boolean;
    live: boolean;
    account: account_t;
    quantity: quantity_t;
    filled: quantity_t;
    replace_pending: boolean;
    replace_quantity: quantity_t;
  end;

  -- What one outcome of a slot writes at L
  outcome_t: record
    accept: boolean;
    open_account: open_t;
    open_position: open_t;
    reserve: open_t;
    release: open_t;
    exec_row: order_row_t;
    order_row: order_row_t;
    account_reserved_write: amount_t;
    account_released_write: amount_t;
    position_reserved_write: amount_t;
    position_released_write: amount_t;
  end;

  slot_t: record
    valid: boolean;
    session: session_t;
    order: order_kind_t;
    order_account: account_t;
    exec: exec_kind_t;
    exec_account: account_t;
    exec_gen: boolean;
    stamp: epoch_t;

    -- reads at S
    account_reserved: amount_t;
    account_released: amount_t;
    exec_account_released: amount_t;
    exec_row_read: order_row_t;
    account_limit: limit_t;

    -- reads at the late read stage
    position_reserved: amount_t;
    position_released: amount_t;
    exec_position_released: amount_t;
    order_row_read: order_row_t;
    instrument_limit: limit_t;

    -- outcomes by {accept of the slot two ahead, accept of the slot one ahead}
    outcome: array [combo_t] of outcome_t;
  end;

  -- A slot after L, as younger slots forward it
  retired_t: record
    valid: boolean;
    session: session_t;
    accept: boolean;
    order_account: account_t;
    reserve: open_t;
    order_row: order_row_t;
    exec: boolean;
    exec_account: account_t;
    release: open_t;
    exec_row: order_row_t;
  end;

  version_t: record
    tag: epoch_t;
    value: limit_t;
  end;

  limit_entry_t: record
    version: array [0..1] of version_t;
    newest: 0..1;
  end;

  venue_order_t: record
    gen: boolean;
    live: boolean;
    account: account_t;
    quantity: quantity_t;
    filled: quantity_t;
    replace_requested: boolean;
  end;

var
  mode: mode_t;
  cycle_session: session_t;
  pipe: array [1..LEDGER_STAGE] of slot_t;
  retired: array [0..RETIRED_DEPTH-1] of retired_t;
  accepted_one_ahead: boolean;
  accepted_two_ahead: boolean;

  -- tables, each written only at L
  order_table: array [session_t] of order_row_t;
  account_reserved: array [account_t] of amount_t;
  account_released: array [account_t] of amount_t;
  position_reserved: array [account_t] of amount_t;
  position_released: array [account_t] of amount_t;
  account_limit: array [account_t] of limit_t;
  instrument_limits: limit_entry_t;

  -- epochs and staging
  commit_countdown: array [0..1] of countdown_t;
  boundary_now: boolean;
  boundary_before: boolean;
  hold: 0..STAGING_HOLD;
  staging_valid: boolean;
  staging_value: limit_t;

  -- serial reference
  serial: array [session_t] of order_row_t;
  serial_open: array [account_t] of open_t;
  committed_instrument_limit: array [-2..2] of limit_t;
  shadow_instrument_limit: limit_t;

  -- client and venue
  venue: array [session_t] of venue_order_t;
  client_account: array [session_t] of account_t;
  client_open: array [session_t] of boolean;
  order_spacing: array [session_t] of 0..2;
  exec_spacing: array [session_t] of 0..2;

-- Arithmetic

function larger(a: open_t; b: open_t): open_t;
begin
  if a > b then return a; else return b; endif;
end;

function remaining(quantity: quantity_t; filled: quantity_t): quantity_t;
begin
  if quantity > filled then return quantity - filled; else return 0; endif;
end;

function plus(a: amount_t; b: sum_t): amount_t;
begin
  return (a + b) % MODULUS;
end;

function difference(reserved: amount_t; released: amount_t): open_t;
var d: amount_t;
begin
  d := (reserved + MODULUS - released) % MODULUS;
  assert d <= 4 "open exposure out of range";
  return d;
end;

function combo(two_ahead: boolean; one_ahead: boolean): combo_t;
var c: combo_t;
begin
  c := 0;
  if two_ahead then c := c + 2; endif;
  if one_ahead then c := c + 1; endif;
  return c;
end;

-- Reserved quantity R of an order (price 1, so notional and quantity agree)

function reserved_of(row: order_row_t): open_t;
var r: open_t;
begin
  if !row.live then return 0; endif;
  r := remaining(row.quantity, row.filled);
  if row.replace_pending then
    r := larger(r, remaining(row.replace_quantity, row.filled));
  endif;
  return r;
end;

procedure end_order(var row: order_row_t);
var gen: boolean;
begin
  gen := row.gen;
  undefine row;
  row.gen := gen;
  row.live := false;
end;

-- Execution lane: what a report does to the order it names

procedure apply_exec(kind: exec_kind_t; gen: boolean; var row: order_row_t; var release: open_t);
var before: open_t;
begin
  release := 0;
  if kind = EXEC_NONE then return; endif;

  -- a report for another generation or for an ended order changes nothing
  if row.gen != gen | !row.live then return; endif;

  before := reserved_of(row);
  switch kind
  case EXEC_FILL:
    row.filled := row.filled + 1;
  case EXEC_CANCELLED:
    end_order(row);
  case EXEC_REPLACED:
    assert row.replace_pending "replace answer without a pending replace";
    row.quantity := row.replace_quantity;
    row.replace_pending := false;
    undefine row.replace_quantity;
  case EXEC_REPLACE_REJECTED:
    assert row.replace_pending "replace answer without a pending replace";
    row.replace_pending := false;
    undefine row.replace_quantity;
  endswitch;

  -- terminal once the leaves are gone and nothing is pending
  if row.live & row.filled >= row.quantity & !row.replace_pending then
    end_order(row);
  endif;

  assert reserved_of(row) <= before "execution lane raised R";
  release := before - reserved_of(row);
end;

-- Order lane: the order rules and the reservation the record would make

procedure apply_order(kind: order_kind_t; account: account_t; var row: order_row_t;
                      var allowed: boolean; var reserve: open_t);
var before: open_t;
begin
  allowed := false;
  reserve := 0;
  before := reserved_of(row);
  switch kind
  case ORDER_NONE:
    return;
  case ORDER_NEW:
    if row.live then return; endif;
    row.gen := !row.gen;
    row.live := true;
    row.account := account;
    row.quantity := 1;
    row.filled := 0;
    row.replace_pending := false;
    undefine row.replace_quantity;
  case ORDER_REPLACE:
    if !row.live then return; endif;
    if row.account != account | row.replace_pending | row.filled >= 2 then return; endif;
    row.replace_pending := true;
    row.replace_quantity := 2;
  endswitch;
  assert reserved_of(row) >= before "order lane lowered R";
  allowed := true;
  reserve := reserved_of(row) - before;
end;

-- Limit versions: the largest tag at or below the stamp, the newest on a tie

function version_for(entry: limit_entry_t; stamp: epoch_t): 0..1;
var a: boolean; b: boolean;
begin
  a := entry.version[0].tag <= stamp;
  b := entry.version[1].tag <= stamp;
  assert a | b "no version for the stamp";
  if a & b then
    if entry.version[0].tag = entry.version[1].tag then return entry.newest; endif;
    if entry.version[0].tag > entry.version[1].tag then return 0; else return 1; endif;
  endif;
  if a then return 0; else return 1; endif;
end;

function limit_for(entry: limit_entry_t; stamp: epoch_t): limit_t;
begin
  return entry.version[version_for(entry, stamp)].value;
end;

-- Forwarding from the slots ahead

function retired_reserve(var r: retired_t; account: account_t): open_t;
begin
  if r.valid & r.accept & r.order_account = account then return r.reserve; endif;
  return 0;
end;

function retired_release(var r: retired_t; account: account_t): open_t;
begin
  if r.valid & r.exec & r.exec_account = account then return r.release; endif;
  return 0;
end;

function ahead_reserve(var y: slot_t; c: combo_t; account: account_t): open_t;
begin
  if y.valid & y.order != ORDER_NONE & y.order_account = account then
    return y.outcome[c].reserve;
  endif;
  return 0;
end;

function ahead_release(var y: slot_t; c: combo_t; account: account_t): open_t;
begin
  if y.valid & y.exec != EXEC_NONE & y.exec_account = account then
    return y.outcome[c].release;
  endif;
  return 0;
end;

procedure forward_retired(var r: retired_t; session: session_t; var row: order_row_t);
begin
  if r.valid & r.session = session then
    if r.exec then row := r.exec_row; endif;
    if r.accept then row := r.order_row; endif;
  endif;
end;

procedure forward_ahead(var y: slot_t; c: combo_t; accept: boolean; session: session_t;
                        var row: order_row_t);
begin
  if y.valid & y.session = session then
    if y.exec != EXEC_NONE then row := y.outcome[c].exec_row; endif;

    -- an order that its own rules reject cannot be accepted, so that outcome is dead
    if accept & y.order != ORDER_NONE & !isundefined(y.outcome[c].order_row.live) then
      row := y.outcome[c].order_row;
    endif;
  endif;
end;

-- Compare stage: every outcome of the slot from its reads and the slots ahead.
-- Slot j ahead writes at L in cycle S+L-j, so a read at stage r misses the
-- slots j = 1 to L-r. Slots three and more ahead have retired (retired[j-3]),
-- the slot two ahead is at L and the slot one ahead is one stage behind it.

procedure compare(var x: slot_t);
var
  two: combo_t;
  one: combo_t;
  row: order_row_t;
  release: open_t;
  allowed: boolean;
  reserve: open_t;
  reserved_sum: sum_t;
  released_sum: sum_t;
  open_account: open_t;
  open_position: open_t;
  a2: boolean;
  a1: boolean;
begin
  alias z: pipe[LEDGER_STAGE]; y: pipe[LEDGER_STAGE - 1] do

  -- select the outcome of the slot two ahead, now at L
  two := combo(accepted_two_ahead, accepted_one_ahead);

  for c: combo_t do
    a2 := c >= 2;
    a1 := c % 2 = 1;
    one := combo(accepted_one_ahead, a2);

    -- execution lane: S read, then the writes of the L slots ahead, oldest first
    if x.exec != EXEC_NONE then
      row := x.exec_row_read;
      for i: 0..RETIRED_DEPTH-1 do
        forward_retired(retired[RETIRED_DEPTH - 1 - i], x.session, row);
      endfor;
      forward_ahead(z, two, a2, x.session, row);
      forward_ahead(y, one, a1, x.session, row);
      apply_exec(x.exec, x.exec_gen, row, release);
      x.outcome[c].exec_row := row;
    else
      release := 0;
      undefine x.outcome[c].exec_row;
    endif;
    x.outcome[c].release := release;

    if x.order != ORDER_NONE then
      -- order lane: late read, the writes of the L-r slots ahead, then its own report
      row := x.order_row_read;
      for i: 0..RETIRED_DEPTH-1 do
        if i >= LATE_READ_STAGE then
          forward_retired(retired[RETIRED_DEPTH - 1 - i], x.session, row);
        endif;
      endfor;
      forward_ahead(z, two, a2, x.session, row);
      forward_ahead(y, one, a1, x.session, row);
      if x.exec != EXEC_NONE then row := x.outcome[c].exec_row; endif;
      apply_order(x.order, x.order_account, row, allowed, reserve);
      x.outcome[c].reserve := reserve;
      if allowed then
        x.outcome[c].order_row := row;
      else
        undefine x.outcome[c].order_row;
      endif;

      -- account ledger: S read, the L slots ahead, then its own report
      reserved_sum := 0;
      released_sum := 0;
      for i: 0..RETIRED_DEPTH-1 do
        reserved_sum := reserved_sum + retired_reserve(retired[i], x.order_account);
        released_sum := released_sum + retired_release(retired[i], x.order_account);
      endfor;
      if a2 then reserved_sum := reserved_sum + ahead_reserve(z, two, x.order_account); endif;
      if a1 then reserved_sum := reserved_sum + ahead_reserve(y, one, x.order_account); endif;
      released_sum := released_sum + ahead_release(z, two, x.order_account)
                    + ahead_release(y, one, x.order_account);
      if x.exec != EXEC_NONE & x.exec_account = x.order_account then
        released_sum := released_sum + release;
      endif;
      open_account := difference(plus(x.account_reserved, reserved_sum),
                                 plus(x.account_released, released_sum));
      x.outcome[c].account_reserved_write := plus(x.account_reserved, reserved_sum + reserve);

      -- positions ledger: late read, the L-r slots ahead, then its own report
      reserved_sum := 0;
      released_sum := 0;
      for i: 0..RETIRED_DEPTH-1 do
        if i < RETIRED_DEPTH - LATE_READ_STAGE then
          reserved_sum := reserved_sum + retired_reserve(retired[i], x.order_account);
          released_sum := released_sum + retired_release(retired[i], x.order_account);
        endif;
      endfor;
      if a2 then reserved_sum := reserved_sum + ahead_reserve(z, two, x.order_account); endif;
      if a1 then reserved_sum := reserved_sum + ahead_reserve(y, one, x.order_account); endif;
      released_sum := released_sum + ahead_release(z, two, x.order_account)
                    + ahead_release(y, one, x.order_account);
      if x.exec != EXEC_NONE & x.exec_account = x.order_account then
        released_sum := released_sum + release;
      endif;
      open_position := difference(plus(x.position_reserved, reserved_sum),
                                  plus(x.position_released, released_sum));
      x.outcome[c].position_reserved_write := plus(x.position_reserved, reserved_sum + reserve);

      -- headroom against the limits of the slot's own epoch
      x.outcome[c].accept := allowed
        & (reserve = 0
           | (open_account + reserve <= x.account_limit
              & open_position + reserve <= x.instrument_limit));
      x.outcome[c].open_account := open_account;
      x.outcome[c].open_position := open_position;
    else
      x.outcome[c].accept := false;
    endif;

    -- execution lane's own ledger rows, read at S and at the late read stage
    if x.exec != EXEC_NONE then
      released_sum := 0;
      for i: 0..RETIRED_DEPTH-1 do
        released_sum := released_sum + retired_release(retired[i], x.exec_account);
      endfor;
      released_sum := released_sum + ahead_release(z, two, x.exec_account)
                    + ahead_release(y, one, x.exec_account);
      x.outcome[c].account_released_write := plus(x.exec_account_released, released_sum + release);
      released_sum := 0;
      for i: 0..RETIRED_DEPTH-1 do
        if i < RETIRED_DEPTH - LATE_READ_STAGE then
          released_sum := released_sum + retired_release(retired[i], x.exec_account);
        endif;
      endfor;
      released_sum := released_sum + ahead_release(z, two, x.exec_account)
                    + ahead_release(y, one, x.exec_account);
      x.outcome[c].position_released_write :=
        plus(x.exec_position_released, released_sum + release);
    endif;
  endfor;
  endalias;

  cover "release depends on the order lane two slots ahead"
    x.exec != EXEC_NONE & x.outcome[0].release != x.outcome[2].release;
  cover "decision depends on the slot one ahead"
    x.order != ORDER_NONE & x.outcome[0].accept != x.outcome[1].accept;
end;

-- Ledger stage: select the outcome, check it against the serial order, write

procedure ledger_stage();
var
  chosen: outcome_t;
  allowed: boolean;
  reserve: open_t;
  release: open_t;
  serial_accept: boolean;
  saved: order_row_t;
  r: retired_t;
begin
  alias x: pipe[LEDGER_STAGE] do
  undefine r;
  r.valid := x.valid;
  r.accept := false;
  if x.valid then
    chosen := x.outcome[combo(accepted_two_ahead, accepted_one_ahead)];

    -- serial order: the report first
    alias so: serial[x.session] do
    apply_exec(x.exec, x.exec_gen, so, release);
    if x.exec != EXEC_NONE then
      assert chosen.release = release "release differs from the serial order";
      serial_open[x.exec_account] := serial_open[x.exec_account] - release;
    endif;

    -- then the order, against the limits of its own epoch
    if x.order != ORDER_NONE then
      assert chosen.open_account = serial_open[x.order_account]
        "account exposure used at L differs from the serial order";
      assert chosen.open_position = serial_open[x.order_account]
        "position exposure used at L differs from the serial order";
      saved := so;
      apply_order(x.order, x.order_account, so, allowed, reserve);
      serial_accept := allowed
        & (reserve = 0
           | (serial_open[x.order_account] + reserve <= account_limit[x.order_account]
              & serial_open[x.order_account] + reserve <= committed_instrument_limit[x.stamp]));
      assert chosen.accept = serial_accept "decision differs from the serial order";
      cover "report and order of one account in one slot"
        x.exec != EXEC_NONE & release > 0 & x.exec_account = x.order_account;
      cover "order of the older epoch after a boundary" x.stamp = -1 & !serial_accept;
      cover "order two epochs behind" x.stamp = -2;
      if serial_accept then
        assert chosen.reserve = reserve "reservation differs from the serial order";
        serial_open[x.order_account] := serial_open[x.order_account] + reserve;
      else
        so := saved;
      endif;
    endif;
    endalias;

    -- write each ledger half from its own lane, and the order row
    if x.exec != EXEC_NONE then
      order_table[x.session] := chosen.exec_row;
      account_released[x.exec_account] := chosen.account_released_write;
      position_released[x.exec_account] := chosen.position_released_write;
    endif;
    if x.order != ORDER_NONE & chosen.accept then
      order_table[x.session] := chosen.order_row;
      account_reserved[x.order_account] := chosen.account_reserved_write;
      position_reserved[x.order_account] := chosen.position_reserved_write;
    endif;

    -- the venue learns what the gate forwarded, the client learns of a reject
    alias v: venue[x.session] do
    if x.order = ORDER_NEW & chosen.accept then
      v.gen := chosen.order_row.gen;
      v.live := true;
      v.account := x.order_account;
      v.quantity := 1;
      v.filled := 0;
      v.replace_requested := false;
    elsif x.order = ORDER_REPLACE & chosen.accept then
      v.replace_requested := true;
    elsif x.order = ORDER_NEW then
      client_open[x.session] := false;
    endif;
    endalias;

    -- hand the slot to the younger slots
    r.session := x.session;
    r.accept := x.order != ORDER_NONE & chosen.accept;
    if r.accept then
      r.order_account := x.order_account;
      r.reserve := chosen.reserve;
      r.order_row := chosen.order_row;
    endif;
    r.exec := x.exec != EXEC_NONE;
    if r.exec then
      r.exec_account := x.exec_account;
      r.release := chosen.release;
      r.exec_row := chosen.exec_row;
    endif;
  endif;
  for i: 0..RETIRED_DEPTH-2 do
    retired[RETIRED_DEPTH - 1 - i] := retired[RETIRED_DEPTH - 2 - i];
  endfor;
  retired[0] := r;
  accepted_two_ahead := accepted_one_ahead;
  accepted_one_ahead := r.accept;
  endalias;

  -- outcomes that assumed the other answer for this slot are dead
  for c: combo_t do
    if (c >= 2) != r.accept then undefine pipe[LEDGER_STAGE - 2].outcome[c]; endif;
    if (c % 2 = 1) != r.accept then undefine pipe[LEDGER_STAGE - 1].outcome[c]; endif;
  endfor;
end;

-- Reads at S and at the late read stage, before this cycle's write at L

procedure read_at_slot(var x: slot_t);
begin
  if x.order != ORDER_NONE then
    x.account_reserved := account_reserved[x.order_account];
    x.account_released := account_released[x.order_account];
    x.account_limit := account_limit[x.order_account];

    -- check the versioned entry at S too, where account limits are read
    assert limit_for(instrument_limits, x.stamp) = committed_instrument_limit[x.stamp]
      "limits read at S from another epoch";
  endif;
  if x.exec != EXEC_NONE then
    x.exec_account_released := account_released[x.exec_account];
    x.exec_row_read := order_table[x.session];
  endif;
end;

procedure read_late(var x: slot_t);
begin
  if !x.valid then return; endif;
  if x.order != ORDER_NONE then
    x.position_reserved := position_reserved[x.order_account];
    x.position_released := position_released[x.order_account];
    x.order_row_read := order_table[x.session];
    x.instrument_limit := limit_for(instrument_limits, x.stamp);
    assert x.instrument_limit = committed_instrument_limit[x.stamp]
      "instrument limits read from another epoch";
  endif;
  if x.exec != EXEC_NONE then
    x.exec_position_released := position_released[x.exec_account];
  endif;
end;

procedure drop_reads(var x: slot_t);
begin
  undefine x.account_reserved;
  undefine x.account_released;
  undefine x.exec_account_released;
  undefine x.exec_row_read;
  undefine x.account_limit;
  undefine x.position_reserved;
  undefine x.position_released;
  undefine x.exec_position_released;
  undefine x.order_row_read;
  undefine x.instrument_limit;
end;

-- Epochs are numbered relative to the one that completing records get now,
-- and every number shifts down by one at a boundary. -3 stands for any older epoch.

procedure shift_epochs();
begin
  for k: 1..LEDGER_STAGE do
    if pipe[k].valid & pipe[k].order != ORDER_NONE then
      assert pipe[k].stamp > -2 "three epochs in flight";
      pipe[k].stamp := pipe[k].stamp - 1;
    endif;
  endfor;
  for v: 0..1 do
    if instrument_limits.version[v].tag > -3 then
      instrument_limits.version[v].tag := instrument_limits.version[v].tag - 1;
    endif;
  endfor;
  for k: -2..1 do
    if isundefined(committed_instrument_limit[k + 1]) then
      undefine committed_instrument_limit[k];
    else
      committed_instrument_limit[k] := committed_instrument_limit[k + 1];
    endif;
  endfor;
  undefine committed_instrument_limit[2];
end;

function pending_commits(): 0..2;
var n: 0..2;
begin
  n := 0;
  for i: 0..1 do
    if commit_countdown[i] > 0 then n := n + 1; endif;
  endfor;
  return n;
end;

procedure write_version(var entry: limit_entry_t; value: limit_t);
var target: 0..1;
begin
  target := 1 - version_for(entry, 0);
  entry.version[target].tag := 1;
  entry.version[target].value := value;
  entry.newest := target;
end;

-- Keep every released half at zero by moving both halves of an account alike.
-- Only the difference of the two halves is ever used, so no outcome changes,
-- and the model does not count one exposure at every accumulator value.

procedure rebase(a: account_t);
var account_shift: amount_t; position_shift: amount_t;
begin
  account_shift := (MODULUS - account_released[a]) % MODULUS;
  position_shift := (MODULUS - position_released[a]) % MODULUS;
  account_reserved[a] := plus(account_reserved[a], account_shift);
  account_released[a] := plus(account_released[a], account_shift);
  position_reserved[a] := plus(position_reserved[a], position_shift);
  position_released[a] := plus(position_released[a], position_shift);
  for k: 1..LEDGER_STAGE do
    alias x: pipe[k] do
    if x.valid & x.order != ORDER_NONE & x.order_account = a then
      if !isundefined(x.account_reserved) then
        x.account_reserved := plus(x.account_reserved, account_shift);
        x.account_released := plus(x.account_released, account_shift);
      endif;
      if !isundefined(x.position_reserved) then
        x.position_reserved := plus(x.position_reserved, position_shift);
        x.position_released := plus(x.position_released, position_shift);
      endif;
      for c: combo_t do
        if !isundefined(x.outcome[c].account_reserved_write) then
          x.outcome[c].account_reserved_write :=
            plus(x.outcome[c].account_reserved_write, account_shift);
          x.outcome[c].position_reserved_write :=
            plus(x.outcome[c].position_reserved_write, position_shift);
        endif;
      endfor;
    endif;
    if x.valid & x.exec != EXEC_NONE & x.exec_account = a then
      if !isundefined(x.exec_account_released) then
        x.exec_account_released := plus(x.exec_account_released, account_shift);
      endif;
      if !isundefined(x.exec_position_released) then
        x.exec_position_released := plus(x.exec_position_released, position_shift);
      endif;
      for c: combo_t do
        if !isundefined(x.outcome[c].account_released_write) then
          x.outcome[c].account_released_write :=
            plus(x.outcome[c].account_released_write, account_shift);
          x.outcome[c].position_released_write :=
            plus(x.outcome[c].position_released_write, position_shift);
        endif;
      endfor;
    endif;
    endalias;
  endfor;
end;

-- A limit version that no stamp in flight can select holds nothing of use,
-- and neither does a committed value that no stamp in flight can name.

procedure tidy_entry(var entry: limit_entry_t);
begin
  for v: 0..1 do
    alias mine: entry.version[v]; other: entry.version[1 - v] do
    if other.tag <= -2
       & (mine.tag < other.tag | (mine.tag = other.tag & entry.newest != v)) then
      mine.tag := -3;
      undefine mine.value;
      if other.tag = -3 then entry.newest := 1 - v; endif;
    endif;
    endalias;
  endfor;
end;

procedure tidy_epochs();
var oldest: epoch_t;
begin
  tidy_entry(instrument_limits);
  oldest := 0;
  if boundary_now then oldest := -1; endif;
  for k: 1..LEDGER_STAGE do
    if pipe[k].valid & pipe[k].order != ORDER_NONE then
      if pipe[k].stamp < oldest then oldest := pipe[k].stamp; endif;
    endif;
  endfor;
  for k: -2..-1 do
    if k < oldest then
      undefine committed_instrument_limit[k];
    endif;
  endfor;
end;

-- Only the equality of generations is ever used, so flip every copy of a
-- session's generation to keep its order table entry at false.

procedure flip_row(var row: order_row_t);
begin
  if !isundefined(row.gen) then row.gen := !row.gen; endif;
end;

procedure normalize_generation(h: session_t);
begin
  if !order_table[h].gen then return; endif;
  flip_row(order_table[h]);
  flip_row(serial[h]);
  if !isundefined(venue[h].gen) then venue[h].gen := !venue[h].gen; endif;
  for k: 1..LEDGER_STAGE do
    alias x: pipe[k] do
    if x.valid & x.session = h then
      if x.exec != EXEC_NONE then x.exec_gen := !x.exec_gen; endif;
      flip_row(x.exec_row_read);
      flip_row(x.order_row_read);
      for c: combo_t do
        flip_row(x.outcome[c].exec_row);
        flip_row(x.outcome[c].order_row);
      endfor;
    endif;
    endalias;
  endfor;
  for i: 0..RETIRED_DEPTH-1 do
    if retired[i].valid & retired[i].session = h then
      flip_row(retired[i].order_row);
      flip_row(retired[i].exec_row);
    endif;
  endfor;
end;

-- One clock cycle

procedure clock(order: order_kind_t; order_account: account_t; exec: exec_kind_t;
                completion_delay: 1..2; commit: boolean; stage: boolean;
                stage_value: limit_t);
var boundary: boolean; x: slot_t;
begin
  -- commit boundaries that fall in this cycle
  boundary := false;
  for i: 0..1 do
    if commit_countdown[i] > 0 then
      commit_countdown[i] := commit_countdown[i] - 1;
      if commit_countdown[i] = 0 then boundary := true; endif;
    endif;
  endfor;
  if commit_countdown[0] = 0 then
    commit_countdown[0] := commit_countdown[1];
    commit_countdown[1] := 0;
  endif;
  if boundary then
    shift_epochs();
    hold := STAGING_HOLD;
  elsif hold > 0 then
    hold := hold - 1;
  endif;
  boundary_before := boundary_now;
  boundary_now := boundary;

  -- the slot entering at S, stamped with the epoch of its completion cycle
  undefine x;
  x.valid := order != ORDER_NONE | exec != EXEC_NONE;
  if x.valid then
    x.session := cycle_session;
    x.order := order;
    x.exec := exec;
    if order != ORDER_NONE then
      x.order_account := order_account;
      x.stamp := 0;
      if boundary_now then x.stamp := x.stamp - 1; endif;
      if completion_delay = 2 & boundary_before then x.stamp := x.stamp - 1; endif;
    endif;
    if exec != EXEC_NONE then
      x.exec_account := venue[cycle_session].account;
      x.exec_gen := venue[cycle_session].gen;
    endif;
    read_at_slot(x);
  endif;
  read_late(pipe[LATE_READ_STAGE]);

  -- compare stage, then the ledger stage
  if pipe[COMPARE_STAGE].valid then
    compare(pipe[COMPARE_STAGE]);
    drop_reads(pipe[COMPARE_STAGE]);
  endif;
  ledger_stage();

  -- a staging write waits from a commit write until the hold after its boundary ends
  if staging_valid & hold = 0 & pending_commits() = 0 then
    write_version(instrument_limits, staging_value);
    shadow_instrument_limit := staging_value;
    staging_valid := false;
    undefine staging_value;
  endif;

  cover "staging write waits for a pending commit" staging_valid & pending_commits() > 0;
  cover "two commits pending" pending_commits() = 2;

  -- software writes this cycle
  if commit then
    committed_instrument_limit[pending_commits() + 1] := shadow_instrument_limit;
    if commit_countdown[0] = 0 then
      commit_countdown[0] := COMMIT_DELAY;
    else
      commit_countdown[1] := COMMIT_DELAY;
    endif;
  endif;
  if stage then
    staging_valid := true;
    staging_value := stage_value;
  endif;

  -- advance the pipeline
  for k: 2..LEDGER_STAGE do
    pipe[LEDGER_STAGE + 2 - k] := pipe[LEDGER_STAGE + 1 - k];
  endfor;
  pipe[1] := x;
  cycle_session := 1 - cycle_session;
  for a: account_t do
    rebase(a);
  endfor;
  for h: session_t do
    normalize_generation(h);
  endfor;
  tidy_epochs();
end;

-- Start after reset and the initialization sweep

procedure reset(m: mode_t);
begin
  mode := m;
  cycle_session := 0;
  for k: 1..LEDGER_STAGE do
    undefine pipe[k];
    pipe[k].valid := false;
  endfor;
  for i: 0..RETIRED_DEPTH-1 do
    undefine retired[i];
    retired[i].valid := false;
  endfor;
  accepted_one_ahead := false;
  accepted_two_ahead := false;

  for h: session_t do
    undefine order_table[h];
    order_table[h].gen := false;
    order_table[h].live := false;
    serial[h] := order_table[h];
    undefine venue[h];
    venue[h].live := false;
    venue[h].replace_requested := false;
    client_account[h] := 0;
    client_open[h] := false;
    order_spacing[h] := 0;
    exec_spacing[h] := 0;
  endfor;

  -- set limits, one open unit for account 0 in ledger mode
  for a: account_t do
    account_reserved[a] := 0;
    account_released[a] := 0;
    position_reserved[a] := 0;
    position_released[a] := 0;
    serial_open[a] := 0;
    if a = 0 & m = MODE_LEDGER then account_limit[a] := 1; else account_limit[a] := 3; endif;
  endfor;
  for v: 0..1 do
    instrument_limits.version[v].tag := -3;
    instrument_limits.version[v].value := 2;
  endfor;
  instrument_limits.newest := 0;
  shadow_instrument_limit := 2;
  undefine committed_instrument_limit;
  for k: -2..0 do
    committed_instrument_limit[k] := 2;
  endfor;

  for i: 0..1 do commit_countdown[i] := 0; endfor;
  boundary_now := false;
  boundary_before := false;
  hold := 0;
  staging_valid := false;
  undefine staging_value;
end;

startstate "reset, fixed limits and full traffic"
begin
  reset(MODE_LEDGER);
end;

startstate "reset, commits and staging in every cycle"
begin
  reset(MODE_EPOCH);
end;

-- Every cycle: one slot of traffic and, in epoch mode, at most one software write.
-- traffic: 0 none, 1 and 2 a new order for account 0 or 1, 3 a replace.
-- software: 0 none, 1 commit, 2 and 3 stage the instrument entry with a limit of 0 or 3.

ruleset traffic: 0..3; exec: exec_kind_t; completion_delay: 1..2; software: 0..3 do
  rule "clock"
    (traffic != 0 | completion_delay = 1)

    -- space each stream's records 6 cycles apart, every third slot of its session
    & (traffic != 0 -> order_spacing[cycle_session] = 0)
    & (exec != EXEC_NONE -> exec_spacing[cycle_session] = 0)

    -- send a new order only after the last one ended, a replace only while one is open
    & ((traffic = 1 | traffic = 2) -> !client_open[cycle_session])
    & (traffic = 3 -> client_open[cycle_session])

    -- report only what the venue can
    & (exec = EXEC_FILL -> (venue[cycle_session].live
                            & venue[cycle_session].filled < venue[cycle_session].quantity))
    & (exec = EXEC_CANCELLED -> venue[cycle_session].live)
    & (exec = EXEC_REPLACED -> (venue[cycle_session].live
                                & venue[cycle_session].replace_requested
                                & venue[cycle_session].filled < 2))
    & (exec = EXEC_REPLACE_REJECTED -> (!venue[cycle_session].live
                                        & venue[cycle_session].replace_requested))

    -- Epoch mode sends only session 0's new orders and venue cancels, so that
    -- software can write in every cycle without the state count exploding.
    & (mode = MODE_LEDGER -> software = 0)
    & (mode = MODE_EPOCH -> (traffic != 2 & traffic != 3
                             & (exec = EXEC_NONE | exec = EXEC_CANCELLED)
                             & (cycle_session = 0 | (traffic = 0 & exec = EXEC_NONE))))
    & (software = 1 -> pending_commits() < 2)
    & (software >= 2 -> !staging_valid)
  ==>
  var
    session: session_t;
    order: order_kind_t;
    order_account: account_t;
  begin
    session := cycle_session;
    if traffic != 0 then
      order_spacing[session] := 2;
    elsif order_spacing[session] > 0 then
      order_spacing[session] := order_spacing[session] - 1;
    endif;
    if exec != EXEC_NONE then
      exec_spacing[session] := 2;
    elsif exec_spacing[session] > 0 then
      exec_spacing[session] := exec_spacing[session] - 1;
    endif;

    -- the client's record
    switch traffic
    case 0:
      order := ORDER_NONE;
      order_account := 0;
    case 1, 2:
      order := ORDER_NEW;
      order_account := traffic - 1;
      client_account[session] := order_account;
      client_open[session] := true;
    else
      order := ORDER_REPLACE;
      order_account := client_account[session];
    endswitch;

    -- the venue's report
    alias v: venue[session] do
    switch exec
    case EXEC_FILL:
      v.filled := v.filled + 1;
      if v.filled = v.quantity then v.live := false; endif;
    case EXEC_CANCELLED:
      v.live := false;
    case EXEC_REPLACED:
      v.quantity := 2;
      v.replace_requested := false;
    case EXEC_REPLACE_REJECTED:
      v.replace_requested := false;
    else
    endswitch;
    endalias;

    clock(order, order_account, exec, completion_delay, software = 1, software >= 2,
          (software = 3 ? 3 : 0));

    -- once the venue has nothing left to say, the client may send a new order
    alias v: venue[session] do
    if !v.live & !v.replace_requested & !isundefined(v.quantity) then
      undefine v.quantity;
      undefine v.filled;
      client_open[session] := false;
    endif;
    endalias;
  end;
end;

-- Invariants

invariant "ledger halves hold the serial exposure"
  forall a: account_t do
    difference(account_reserved[a], account_released[a]) = serial_open[a]
    & difference(position_reserved[a], position_released[a]) = serial_open[a]
  endforall;

invariant "order table holds the serial order"
  forall h: session_t do order_table[h] = serial[h] endforall;

invariant "serial exposure is the sum of R over live orders"
  forall a: account_t do
    serial_open[a] = (serial[0].live & serial[0].account = a ? reserved_of(serial[0]) : 0)
                   + (serial[1].live & serial[1].account = a ? reserved_of(serial[1]) : 0)
  endforall;

-- With nothing of a session in flight and nothing left for its venue to say,
-- the gate holds no live order for it, so the session can always start again.
invariant "gate and venue agree at rest"
  forall h: session_t do
    (!venue[h].live & !venue[h].replace_requested
     & !exists k: 1..LEDGER_STAGE do pipe[k].valid & pipe[k].session = h endexists)
    -> !order_table[h].live
  endforall;
