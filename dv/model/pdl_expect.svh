// Expected level of one output pin, with a window for every announced change
class pdl_expect;
  string name;
  logic value;
  logic target;
  bit pending;
  bit loose;
  longint unsigned earliest;
  longint unsigned latest;
  longint unsigned changed_at;
  longint unsigned announced_at;

  // A change announced to follow the pending one, as for a warm reset pulse of one cycle
  bit queued;
  logic queued_value;
  longint unsigned queued_earliest;
  longint unsigned queued_latest;

  function new(string name, logic value);
    this.name = name;
    this.value = value;
  endfunction

  // Take a level as known from now on, without a window
  function void set(logic value);
    this.value = value;
    pending = 0;
    loose = 0;
    queued = 0;
  endfunction

  function void change(logic value, longint unsigned earliest, longint unsigned latest);
    queued = 0;
    if (value === this.value) begin
      pending = 0;
      return;
    end
    if (pending && value === target) begin
      this.earliest = earliest;
      this.latest = latest;
      return;
    end
    target = value;
    pending = 1;
    loose = 0;
    this.earliest = earliest;
    this.latest = latest;
    announced_at = cycle;
  endfunction

  // A change after the pending one has landed, or at once if none is pending
  function void change_next(logic value, longint unsigned earliest, longint unsigned latest);
    if (pending && value !== target) begin
      queued = 1;
      queued_value = value;
      queued_earliest = earliest;
      queued_latest = latest;
      return;
    end
    change(value, earliest, latest);
  endfunction

  // The pin could not be read in this cycle: an announced change counts as landed once it is due
  function void unread(longint unsigned now);
    if (!pending || loose || now < latest) return;
    value = target;
    pending = 0;
    if (queued) change(queued_value, queued_earliest, queued_latest);
  endfunction

  // Stop checking until the next set or change, for situations the specification leaves open
  function void free();
    loose = 1;
    pending = 0;
    queued = 0;
  endfunction

  // Returns 1 in the cycle an announced change lands
  function bit check(logic seen, longint unsigned now);
    if (loose) begin
      value = seen;
      return 0;
    end
    if (pending) begin
      if (seen === target) begin
        if (now < earliest)
          tb_error($sformatf("%s changed to %b at %0d, expected not before %0d", name, seen, now,
                             earliest));
        value = target;
        pending = 0;
        changed_at = now;
        if (queued) change(queued_value, queued_earliest, queued_latest);
        return 1;
      end
      if (now > latest) begin
        tb_error($sformatf("%s still %b at %0d, expected %b by %0d", name, seen, now, target,
                           latest));
        value = target;
        pending = 0;
        loose = 1;
      end
      return 0;
    end
    if (seen !== value) begin
      tb_error($sformatf("%s changed to %b at %0d unexpectedly", name, seen, now));
      value = seen;
      changed_at = now;
    end
    return 0;
  endfunction
endclass
