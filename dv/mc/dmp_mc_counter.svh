// =============================================================================
// dmp_mc_counter.svh : counter model with steps of open cycle
// =============================================================================

typedef class dmp_mc_model;

// A step lands in some cycle from lo to hi. Where hi waits on the build of an
// event, hi_event names it. A step that a clear may or may not have caught
// counts as maybe. A step of a fragment that may have been dropped carries
// the fragment's entry serial as tag until the merge settles it.
typedef struct {
  longint lo;
  longint hi;
  int     hi_event;
  bit     maybe;
  int     tag;
} dmp_mc_step_t;

class dmp_mc_counter;
  longint       limit;
  longint       base;
  dmp_mc_step_t steps[$];
  longint       total;

  function new(longint limit);
    this.limit = limit;
  endfunction

  function dmp_mc_counter copy();
    dmp_mc_counter other = new(limit);
    other.base  = base;
    other.steps = steps;
    other.total = total;
    return other;
  endfunction

  function void step(longint lo, longint hi, int hi_event = -1, bit maybe = 1'b0, int tag = -1);
    dmp_mc_step_t item;
    item.lo       = lo;
    item.hi       = hi;
    item.hi_event = hi_event;
    item.maybe    = maybe;
    item.tag      = tag;
    steps.push_back(item);
    total++;
  endfunction

  // A tagged step is kept as it stands if it happened, else removed.
  function void settle(int tag, bit happened);
    for (int i = steps.size() - 1; i >= 0; i--) begin
      if (steps[i].tag != tag) continue;
      if (happened) steps[i].tag = -1;
      else begin
        steps.delete(i);
        total--;
      end
    end
  endfunction

  function longint step_hi(dmp_mc_step_t item, dmp_mc_model model);
    longint hi;
    hi = item.hi;
    if (item.hi_event >= 0) begin
      longint built;
      built = model.build_hi_of(item.hi_event);
      if (built < hi) hi = built;
    end
    return hi;
  endfunction

  // Clear answered in cycle at: the steps of that cycle still count.
  function void clear(longint at, dmp_mc_model model);
    dmp_mc_step_t kept[$];
    base = 0;
    foreach (steps[i]) begin
      if (step_hi(steps[i], model) < at) continue;
      if (steps[i].lo < at) steps[i].maybe = 1'b1;
      kept.push_back(steps[i]);
    end
    steps = kept;
  endfunction

  // Counts that a read of the events up to cycle x may return.
  function void bounds(longint x, dmp_mc_model model, output longint sure, output longint possible);
    sure     = base;
    possible = base;
    foreach (steps[i]) begin
      if (steps[i].lo <= x) possible++;
      if (!steps[i].maybe && steps[i].tag < 0 && step_hi(steps[i], model) <= x) sure++;
    end
    if (sure > limit) sure = limit;
    if (possible > limit) possible = limit;
  endfunction

  // folds the steps that are certain and old into the base
  function void prune(longint cutoff, dmp_mc_model model);
    dmp_mc_step_t kept[$];
    if (steps.size() < 64) return;
    foreach (steps[i]) begin
      if (!steps[i].maybe && steps[i].tag < 0 && step_hi(steps[i], model) < cutoff) base++;
      else kept.push_back(steps[i]);
    end
    steps = kept;
  endfunction
endclass
