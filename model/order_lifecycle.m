-- Order lifecycle between client, gate and venue

const
  QTY_MAX: 3;
  PRICE_MAX: 2;
  GEN_COUNT: 2;
  VENUE_DEPTH: 2;
  REPORT_DEPTH: 3;
  REQUEST_BUDGET: 2;
  KILL_BUDGET: 1;
  LEDGER_MAX: 6;

type
  order_t: 1..2;
  qty_t: 0..QTY_MAX+1;
  price_t: 1..PRICE_MAX;
  gen_t: 0..GEN_COUNT-1;
  coid_t: 0..1;
  instrument_t: 0..1;
  ledger_t: 0..LEDGER_MAX;
  position_t: 0..2*QTY_MAX+2;
  budget_t: 0..REQUEST_BUDGET;

  request_kind_t: enum { REQ_NEW, REQ_CANCEL, REQ_REPLACE };

  report_kind_t: enum {
    EXE_ACK, EXE_PARTIAL_FILL, EXE_FILL, EXE_CANCELLED, EXE_REJECTED,
    EXE_REPLACED, EXE_CANCEL_REJECTED, EXE_REPLACE_REJECTED
  };

  anomaly_t: enum {
    ANOMALY_NONE, ANOMALY_UNKNOWN, ANOMALY_LATE_FILL, ANOMALY_OVERFILL,
    ANOMALY_UNATTRIBUTED, ANOMALY_UNEXPECTED
  };

  -- Record on m_ord, tagged with the model's own order number
  request_t: record
    kind: request_kind_t;
    order: order_t;
    gen: gen_t;
    coid: coid_t;
    instrument: instrument_t;
    quantity: qty_t;
    price: price_t;
  end;

  -- Report on s_exe, echoing what the venue was sent
  report_t: record
    kind: report_kind_t;
    order: order_t;
    gen: gen_t;
    coid: coid_t;
    instrument: instrument_t;
    quantity: qty_t;
    price: price_t;
  end;

  venue_status_t: enum { VENUE_NONE, VENUE_LIVE, VENUE_DONE };

  venue_order_t: record
    status: venue_status_t;
    gen: gen_t;
    coid: coid_t;
    instrument: instrument_t;
    quantity: qty_t;
    price: price_t;
    filled: qty_t;
  end;

  -- Order state of the one handle, kept after terminal until reallocated
  handle_t: record
    used: boolean;
    live: boolean;
    owner: order_t;
    gen: gen_t;
    coid: coid_t;
    instrument: instrument_t;
    quantity: qty_t;
    price: price_t;
    filled: qty_t;
    replace_pending: boolean;
    replace_quantity: qty_t;
    replace_price: price_t;
    cancel_pending: boolean;
    open_notional: ledger_t;
    open_quantity: ledger_t;
  end;

var
  -- client
  client_sent: array [order_t] of boolean;
  client_coid: array [order_t] of coid_t;
  client_budget: budget_t;
  kill_budget: 0..KILL_BUDGET;
  overfill_budget: 0..1;

  -- gate
  entry: handle_t;
  handle_free: boolean;
  account_notional: ledger_t;
  account_quantity: ledger_t;
  position: array [instrument_t] of position_t;
  accepted: array [order_t] of boolean;
  freed: array [order_t] of 0..2;

  -- channels
  to_venue_count: 0..VENUE_DEPTH;
  to_venue: array [0..VENUE_DEPTH-1] of request_t;
  to_gate_count: 0..REPORT_DEPTH;
  to_gate: array [0..REPORT_DEPTH-1] of report_t;
  lagging_fill: report_t;

  -- venue
  venue: array [order_t] of venue_order_t;
  executed: array [instrument_t] of position_t;

-- Arithmetic

function larger(a: ledger_t; b: ledger_t): ledger_t;
begin
  if a > b then return a; else return b; endif;
end;

function remaining(quantity: qty_t; filled: qty_t): qty_t;
begin
  if quantity > filled then return quantity - filled; else return 0; endif;
end;

-- Reserved notional R and reserved quantity Q of the handle's order

function reserved_notional_of(h: handle_t): ledger_t;
var r: ledger_t;
begin
  if !h.used | !h.live then return 0; endif;
  r := h.price * remaining(h.quantity, h.filled);
  if h.replace_pending then
    r := larger(r, h.replace_price * remaining(h.replace_quantity, h.filled));
  endif;
  return r;
end;

function reserved_quantity_of(h: handle_t): ledger_t;
var r: ledger_t;
begin
  if !h.used | !h.live then return 0; endif;
  r := remaining(h.quantity, h.filled);
  if h.replace_pending then
    r := larger(r, remaining(h.replace_quantity, h.filled));
  endif;
  return r;
end;

-- Channels

function is_fill(kind: report_kind_t): boolean;
begin
  return kind = EXE_PARTIAL_FILL | kind = EXE_FILL;
end;

function in_flight_fills(instrument: instrument_t): position_t;
var total: position_t;
begin
  total := 0;
  for i: 0..REPORT_DEPTH-1 do
    if i < to_gate_count then
      if is_fill(to_gate[i].kind) & to_gate[i].instrument = instrument then
        total := total + to_gate[i].quantity;
      endif;
    endif;
  endfor;
  if !isundefined(lagging_fill.kind) then
    if lagging_fill.instrument = instrument then
      total := total + lagging_fill.quantity;
    endif;
  endif;
  return total;
end;

procedure send_to_venue(kind: request_kind_t; h: handle_t);
begin
  assert to_venue_count < VENUE_DEPTH "m_ord overflow";
  to_venue[to_venue_count].kind := kind;
  to_venue[to_venue_count].order := h.owner;
  to_venue[to_venue_count].gen := h.gen;
  to_venue[to_venue_count].coid := h.coid;
  to_venue[to_venue_count].instrument := h.instrument;
  if kind = REQ_CANCEL then
    undefine to_venue[to_venue_count].quantity;
    undefine to_venue[to_venue_count].price;
  elsif kind = REQ_REPLACE then
    to_venue[to_venue_count].quantity := h.replace_quantity;
    to_venue[to_venue_count].price := h.replace_price;
  else
    to_venue[to_venue_count].quantity := h.quantity;
    to_venue[to_venue_count].price := h.price;
  endif;
  to_venue_count := to_venue_count + 1;
end;

procedure pop_to_venue();
begin
  for i: 0..VENUE_DEPTH-2 do
    to_venue[i] := to_venue[i + 1];
  endfor;
  undefine to_venue[VENUE_DEPTH - 1];
  to_venue_count := to_venue_count - 1;
end;

procedure send_to_gate(kind: report_kind_t; k: order_t; quantity: qty_t; lag: boolean);
var r: report_t;
begin
  r.kind := kind;
  r.order := k;
  r.gen := venue[k].gen;
  r.coid := venue[k].coid;
  r.instrument := venue[k].instrument;
  if is_fill(kind) then
    r.quantity := quantity;
    r.price := venue[k].price;
  else
    undefine r.quantity;
    undefine r.price;
  endif;
  if lag then
    assert isundefined(lagging_fill.kind) "lag slot busy";
    lagging_fill := r;
  else
    assert to_gate_count < REPORT_DEPTH "s_exe overflow";
    to_gate[to_gate_count] := r;
    to_gate_count := to_gate_count + 1;
  endif;
end;

procedure pop_to_gate();
begin
  for i: 0..REPORT_DEPTH-2 do
    to_gate[i] := to_gate[i + 1];
  endfor;
  undefine to_gate[REPORT_DEPTH - 1];
  to_gate_count := to_gate_count - 1;
end;

-- Gate ledger steps

procedure reserve(r_before: ledger_t; q_before: ledger_t);
var r_after: ledger_t; q_after: ledger_t;
begin
  r_after := reserved_notional_of(entry);
  q_after := reserved_quantity_of(entry);
  assert r_after >= r_before "order lane lowered R";
  assert q_after >= q_before "order lane lowered Q";
  entry.open_notional := entry.open_notional + (r_after - r_before);
  entry.open_quantity := entry.open_quantity + (q_after - q_before);
  account_notional := account_notional + (r_after - r_before);
  account_quantity := account_quantity + (q_after - q_before);
end;

procedure release(r_before: ledger_t; q_before: ledger_t);
var r_after: ledger_t; q_after: ledger_t;
begin
  r_after := reserved_notional_of(entry);
  q_after := reserved_quantity_of(entry);
  assert r_after <= r_before "execution lane raised R";
  assert q_after <= q_before "execution lane raised Q";
  assert entry.open_notional >= r_before - r_after "release below zero";
  assert entry.open_quantity >= q_before - q_after "release below zero";
  entry.open_notional := entry.open_notional - (r_before - r_after);
  entry.open_quantity := entry.open_quantity - (q_before - q_after);
  account_notional := account_notional - (r_before - r_after);
  account_quantity := account_quantity - (q_before - q_after);
end;

procedure terminate();
begin
  entry.live := false;
  undefine entry.quantity;
  undefine entry.price;
  undefine entry.filled;
  undefine entry.replace_quantity;
  undefine entry.replace_price;
  entry.replace_pending := false;
  entry.cancel_pending := false;
  assert !handle_free "handle freed twice";
  handle_free := true;
  freed[entry.owner] := freed[entry.owner] + 1;
  assert freed[entry.owner] = 1 "order freed more than once";
end;

-- Client records, decided in serialization order

procedure gate_new(k: order_t; coid: coid_t; instrument: instrument_t; quantity: qty_t; price: price_t);
begin
  -- DUPLICATE_COID
  if entry.used & entry.live & entry.coid = coid then return; endif;

  -- CAPACITY_ORDERS
  if !handle_free then return; endif;

  -- allocate the handle
  handle_free := false;
  cover "handle reused with the first order's COID" entry.used & entry.coid = coid;
  if entry.used then
    entry.gen := (entry.gen + 1) % GEN_COUNT;
  else
    entry.gen := 0;
  endif;
  entry.used := true;
  entry.live := true;
  entry.owner := k;
  entry.coid := coid;
  entry.instrument := instrument;
  entry.quantity := quantity;
  entry.price := price;
  entry.filled := 0;
  entry.replace_pending := false;
  undefine entry.replace_quantity;
  undefine entry.replace_price;
  entry.cancel_pending := false;
  entry.open_notional := 0;
  entry.open_quantity := 0;
  reserve(0, 0);
  accepted[k] := true;
  send_to_venue(REQ_NEW, entry);
end;

procedure gate_cancel(coid: coid_t);
begin
  -- UNKNOWN_ORDER
  if !(entry.used & entry.live & entry.coid = coid) then return; endif;

  -- CANCEL_PENDING
  if entry.cancel_pending then return; endif;

  entry.cancel_pending := true;
  send_to_venue(REQ_CANCEL, entry);
end;

procedure gate_replace(coid: coid_t; quantity: qty_t; price: price_t);
var r_before: ledger_t; q_before: ledger_t;
begin
  -- UNKNOWN_ORDER, CANCEL_PENDING, REPLACE_PENDING, QTY_BELOW_FILLED
  if !(entry.used & entry.live & entry.coid = coid) then return; endif;
  if entry.cancel_pending then return; endif;
  if entry.replace_pending then return; endif;
  if quantity <= entry.filled then return; endif;

  r_before := reserved_notional_of(entry);
  q_before := reserved_quantity_of(entry);
  entry.replace_pending := true;
  entry.replace_quantity := quantity;
  entry.replace_price := price;
  reserve(r_before, q_before);
  send_to_venue(REQ_REPLACE, entry);
end;

-- Execution reports

function report_matches(r: report_t): boolean;
begin
  return entry.used & entry.gen = r.gen & entry.coid = r.coid
         & entry.instrument = r.instrument;
end;

procedure settle_if_done();
begin
  if entry.live & entry.filled >= entry.quantity
     & !entry.replace_pending & !entry.cancel_pending then
    terminate();
  endif;
end;

function gate_report(r: report_t): anomaly_t;
var r_before: ledger_t; q_before: ledger_t; anomaly: anomaly_t;
begin
  anomaly := ANOMALY_NONE;

  -- reports that match no order
  if !report_matches(r) then
    if is_fill(r.kind) then
      position[r.instrument] := position[r.instrument] + r.quantity;
      return ANOMALY_UNATTRIBUTED;
    endif;
    return ANOMALY_UNKNOWN;
  endif;

  -- reports for a terminal order
  if !entry.live then
    if is_fill(r.kind) then
      position[r.instrument] := position[r.instrument] + r.quantity;
      return ANOMALY_LATE_FILL;
    endif;
    return ANOMALY_UNEXPECTED;
  endif;

  r_before := reserved_notional_of(entry);
  q_before := reserved_quantity_of(entry);

  switch r.kind
  case EXE_ACK:

  case EXE_PARTIAL_FILL, EXE_FILL:
    if r.quantity > remaining(entry.quantity, entry.filled) then
      anomaly := ANOMALY_OVERFILL;
      cover "overfill with a cancel pending" entry.cancel_pending;
      cover "overfill with a replace pending" entry.replace_pending;
    endif;
    cover "fill during a pending replace that raised the price"
      entry.replace_pending & entry.replace_price > entry.price;
    position[entry.instrument] := position[entry.instrument] + r.quantity;
    entry.filled := entry.filled + r.quantity;
    settle_if_done();

  case EXE_CANCELLED, EXE_REJECTED:
    terminate();

  case EXE_REPLACED:
    if !entry.replace_pending then return ANOMALY_UNEXPECTED; endif;
    entry.quantity := entry.replace_quantity;
    entry.price := entry.replace_price;
    entry.replace_pending := false;
    undefine entry.replace_quantity;
    undefine entry.replace_price;
    settle_if_done();

  case EXE_REPLACE_REJECTED:
    if !entry.replace_pending then return ANOMALY_UNEXPECTED; endif;
    cover "replace rejected after fills took the leaves"
      entry.filled >= entry.quantity & !entry.cancel_pending;
    entry.replace_pending := false;
    undefine entry.replace_quantity;
    undefine entry.replace_price;
    settle_if_done();

  case EXE_CANCEL_REJECTED:
    if !entry.cancel_pending then return ANOMALY_UNEXPECTED; endif;
    entry.cancel_pending := false;
    cover "cancel rejected after fills took the leaves"
      entry.filled >= entry.quantity & !entry.replace_pending;
    settle_if_done();
  endswitch;

  -- release exactly the fall in R and Q
  release(r_before, q_before);
  return anomaly;
end;

procedure take_report(r: report_t);
var before: handle_t;
    notional_before: ledger_t; quantity_before: ledger_t;
    anomaly: anomaly_t;
begin
  before := entry;
  notional_before := account_notional;
  quantity_before := account_quantity;
  anomaly := gate_report(r);

  -- races that a correct venue produces
  cover "late fill" anomaly = ANOMALY_LATE_FILL & overfill_budget > 0;
  cover "unattributed fill of the first order after handle reuse"
    anomaly = ANOMALY_UNATTRIBUTED & r.order = 1 & entry.owner = 2;
  cover "unexpected answer from a correct venue"
    anomaly = ANOMALY_UNEXPECTED & overfill_budget > 0;
  cover "unknown answer from a correct venue"
    anomaly = ANOMALY_UNKNOWN & overfill_budget > 0;

  -- flagged reports leave every order and reservation as they were
  if anomaly = ANOMALY_UNKNOWN | anomaly = ANOMALY_UNEXPECTED
     | anomaly = ANOMALY_LATE_FILL | anomaly = ANOMALY_UNATTRIBUTED then
    assert entry = before "flagged report changed the order";
    assert account_notional = notional_before & account_quantity = quantity_before
         "flagged report changed a reservation";
  endif;
end;

-- Start

procedure start_over();
begin
  for k: order_t do
    client_sent[k] := false;
    undefine client_coid[k];
    accepted[k] := false;
    freed[k] := 0;
    venue[k].status := VENUE_NONE;
    undefine venue[k].gen;
    undefine venue[k].coid;
    undefine venue[k].instrument;
    undefine venue[k].quantity;
    undefine venue[k].price;
    undefine venue[k].filled;
  endfor;
  client_budget := REQUEST_BUDGET;
  kill_budget := KILL_BUDGET;
  overfill_budget := 1;

  undefine entry;
  entry.used := false;
  entry.live := false;
  handle_free := true;
  account_notional := 0;
  account_quantity := 0;
  for i: instrument_t do
    position[i] := 0;
    executed[i] := 0;
  endfor;

  to_venue_count := 0;
  undefine to_venue;
  to_gate_count := 0;
  undefine to_gate;
  undefine lagging_fill;
end;

startstate "reset"
begin
  start_over();
end;

-- Client

ruleset quantity: 1..2; price: price_t do
  rule "client sends the first new order"
    !client_sent[1] & to_venue_count < VENUE_DEPTH
  ==>
  begin
    client_sent[1] := true;
    client_coid[1] := 0;
    gate_new(1, 0, 0, quantity, price);
  end;
end;

ruleset coid: coid_t; instrument: instrument_t; quantity: 1..2 do
  rule "client sends the second new order"
    client_sent[1] & !client_sent[2] & to_venue_count < VENUE_DEPTH
  ==>
  begin
    client_sent[2] := true;
    client_coid[2] := coid;
    gate_new(2, coid, instrument, quantity, 1);
  end;
end;

ruleset k: order_t do
  rule "client sends a cancel"
    client_sent[k] & client_budget > 0 & to_venue_count < VENUE_DEPTH
  ==>
  begin
    client_budget := client_budget - 1;
    gate_cancel(client_coid[k]);
  end;
end;

ruleset k: order_t; quantity: 1..QTY_MAX; price: price_t do
  rule "client sends a replace"
    client_sent[k] & client_budget > 0 & to_venue_count < VENUE_DEPTH
  ==>
  begin
    client_budget := client_budget - 1;
    gate_replace(client_coid[k], quantity, price);
  end;
end;

-- Gate cancel from a kill

rule "gate cancels a live order"
  kill_budget > 0 & entry.used & entry.live & !entry.cancel_pending
  & to_venue_count < VENUE_DEPTH
==>
begin
  kill_budget := kill_budget - 1;
  entry.cancel_pending := true;
  send_to_venue(REQ_CANCEL, entry);
end;

-- Gate takes execution reports

rule "gate takes a report"
  to_gate_count > 0
==>
var r: report_t;
begin
  r := to_gate[0];
  pop_to_gate();
  take_report(r);
end;

rule "gate takes a lagging fill"
  !isundefined(lagging_fill.kind)
==>
var r: report_t;
begin
  r := lagging_fill;
  undefine lagging_fill;
  take_report(r);
end;

-- Venue answers requests in order

procedure venue_open(q: request_t);
begin
  alias v: venue[q.order] do
    v.status := VENUE_LIVE;
    v.gen := q.gen;
    v.coid := q.coid;
    v.instrument := q.instrument;
    v.quantity := q.quantity;
    v.price := q.price;
    v.filled := 0;
  endalias;
end;

procedure venue_close(k: order_t);
begin
  venue[k].status := VENUE_DONE;
  undefine venue[k].quantity;
  undefine venue[k].price;
  undefine venue[k].filled;
end;

rule "venue takes a request"
  to_venue_count > 0 & to_gate_count < REPORT_DEPTH
==>
var q: request_t;
begin
  q := to_venue[0];
  pop_to_venue();
  alias v: venue[q.order] do
    switch q.kind
    case REQ_NEW:
      venue_open(q);
      send_to_gate(EXE_ACK, q.order, 0, false);

    case REQ_CANCEL:
      if v.status = VENUE_LIVE then
        send_to_gate(EXE_CANCELLED, q.order, 0, false);
        venue_close(q.order);
      else
        send_to_gate(EXE_CANCEL_REJECTED, q.order, 0, false);
      endif;

    case REQ_REPLACE:
      if v.status = VENUE_LIVE & q.quantity > v.filled then
        v.quantity := q.quantity;
        v.price := q.price;
        send_to_gate(EXE_REPLACED, q.order, 0, false);
      else
        send_to_gate(EXE_REPLACE_REJECTED, q.order, 0, false);
      endif;
    endswitch;
  endalias;
end;

rule "venue rejects a new order"
  to_venue_count > 0 & to_venue[0].kind = REQ_NEW & to_gate_count < REPORT_DEPTH
==>
var q: request_t;
begin
  q := to_venue[0];
  pop_to_venue();
  venue_open(q);
  send_to_gate(EXE_REJECTED, q.order, 0, false);
  venue_close(q.order);
end;

rule "venue refuses a replace it could apply"
  to_venue_count > 0 & to_venue[0].kind = REQ_REPLACE & to_gate_count < REPORT_DEPTH
==>
var q: request_t;
begin
  q := to_venue[0];
  pop_to_venue();
  send_to_gate(EXE_REPLACE_REJECTED, q.order, 0, false);
end;

-- Venue fills, on the stream or late through the lag slot

procedure venue_fill(k: order_t; quantity: qty_t; lag: boolean);
begin
  alias v: venue[k] do
    executed[v.instrument] := executed[v.instrument] + quantity;
    if v.filled + quantity >= v.quantity then
      send_to_gate(EXE_FILL, k, quantity, lag);
      venue_close(k);
    else
      v.filled := v.filled + quantity;
      send_to_gate(EXE_PARTIAL_FILL, k, quantity, lag);
    endif;
  endalias;
end;

ruleset k: order_t; quantity: 1..QTY_MAX; lag: boolean do
  rule "venue fills"
    venue[k].status = VENUE_LIVE
    & quantity <= venue[k].quantity - venue[k].filled
    & (lag -> isundefined(lagging_fill.kind))
    & (!lag -> to_gate_count < REPORT_DEPTH)
  ==>
  begin
    venue_fill(k, quantity, lag);
  end;
end;

-- A faulty venue fills one more than the leaves, once per run

ruleset k: order_t do
  rule "venue overfills"
    overfill_budget > 0 & venue[k].status = VENUE_LIVE & to_gate_count < REPORT_DEPTH
  ==>
  begin
    overfill_budget := overfill_budget - 1;
    venue_fill(k, venue[k].quantity - venue[k].filled + 1, false);
  end;
end;

ruleset k: order_t do
  rule "venue cancels on its own"
    venue[k].status = VENUE_LIVE & to_gate_count < REPORT_DEPTH
  ==>
  begin
    send_to_gate(EXE_CANCELLED, k, 0, false);
    venue_close(k);
  end;
end;

-- Start again once everything has settled

rule "quiescent, start again"
  to_venue_count = 0 & to_gate_count = 0 & isundefined(lagging_fill.kind)
  & !(entry.used & entry.live)
  & venue[1].status != VENUE_LIVE & venue[2].status != VENUE_LIVE
  & client_sent[1]
==>
begin
  for k: order_t do
    assert accepted[k] -> freed[k] = 1 "accepted order never freed";
  endfor;
  for i: instrument_t do
    assert position[i] = executed[i] "position differs from fills";
  endfor;
  assert account_notional = 0 & account_quantity = 0 "reservation left over";
  start_over();
end;

-- Invariants

invariant "order reservation equals R and Q"
  entry.used ->
    (entry.open_notional = reserved_notional_of(entry)
     & entry.open_quantity = reserved_quantity_of(entry));

invariant "account reservation is the sum over live orders"
  account_notional = reserved_notional_of(entry)
  & account_quantity = reserved_quantity_of(entry);

invariant "terminal order holds no reservation"
  (entry.used & !entry.live) -> (entry.open_notional = 0 & entry.open_quantity = 0);

invariant "positions equal the fills"
  forall i: instrument_t do position[i] + in_flight_fills(i) = executed[i] endforall;

invariant "handle free only when its order is terminal"
  handle_free = !(entry.used & entry.live);

invariant "gate and venue agree at rest"
  (to_venue_count = 0 & to_gate_count = 0 & isundefined(lagging_fill.kind)) ->
    forall k: order_t do
      (venue[k].status = VENUE_LIVE) = (entry.used & entry.live & entry.owner = k)
    endforall
    & ((entry.used & entry.live) ->
         (!entry.replace_pending & !entry.cancel_pending
          & entry.quantity = venue[entry.owner].quantity
          & entry.price = venue[entry.owner].price
          & entry.filled = venue[entry.owner].filled));
