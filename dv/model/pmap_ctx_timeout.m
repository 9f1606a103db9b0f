-- timeout bound of one context entry under the touch and sweep rules

const
  PASS : 8;
  TIMEOUT_MAX : 3;
  AGE_MAX : TIMEOUT_MAX * PASS + PASS;

type
  pointer_t : 0 .. PASS - 1;
  timeout_t : 0 .. TIMEOUT_MAX;
  expiry_t : -1 .. TIMEOUT_MAX + 1;
  age_t : 0 .. AGE_MAX;

var
  pointer : pointer_t;
  timeout : timeout_t;
  place : pointer_t;
  valid : boolean;
  expiry : expiry_t;
  timed_out : boolean;
  age : age_t;

function passed() : boolean;
begin
  return pointer >= place;
end;

function expired() : boolean;
begin
  return expiry < 0 | (expiry = 0 & passed());
end;

function live() : boolean;
begin
  return valid & !expired();
end;

-- next cycle, with the visit ahead of any lookup in that cycle
procedure tick();
begin
  if valid & age < AGE_MAX then
    age := age + 1;
  endif;

  if pointer = PASS - 1 then
    pointer := 0;
    if valid & expiry >= 0 then
      expiry := expiry - 1;
    endif;
  else
    pointer := pointer + 1;
  endif;

  if pointer = place & valid & expiry = 0 then
    assert !timed_out "entry timed out twice";
    timed_out := true;
  endif;
end;

procedure touch();
begin
  if passed() then
    expiry := timeout + 1;
  else
    expiry := timeout;
  endif;
  valid := true;
  timed_out := false;
  age := 0;
end;

ruleset t : timeout_t; p : pointer_t do
  startstate "reset"
  begin
    pointer := PASS - 1;
    timeout := t;
    place := p;
    valid := false;
    undefine expiry;
    timed_out := false;
    age := 0;
  end;
end;

rule "idle"
  true
==>
begin
  tick();
end;

-- a hit refreshes the entry, and a packet after the timeout learns it again
rule "packet"
  true
==>
begin
  tick();
  touch();
end;

invariant "never timed out before its limit"
  (valid & expired()) -> age >= timeout * PASS;

invariant "timed out within one pass after its limit"
  live() -> age < timeout * PASS + PASS;

invariant "the lookup agrees with the visit"
  valid -> (expired() = timed_out);
