// Reference GCRA models and traffic tables of the arbiter and regulator testbench.
package reg_arb_model_pkg;
  import okn_pkg::*;

  localparam int unsigned NUM_IO_QUEUES = 128;
  localparam int unsigned NUM_QUEUES = NUM_IO_QUEUES + 1;
  localparam int unsigned NUM_GROUPS = 64;
  localparam longint ONE_CYCLE = 256;  // time unit of every model value
  localparam longint MAX_UNITS = longint'(MDTS_UNITS);

  // CONTRACTS
  typedef struct {
    longint peak_t;
    longint peak_tau;
    longint sust_t;
    longint sust_tau;
    longint byte_t;
    longint byte_tau;
  } contract_t;

  // values are given in cycles and stored in 1/256 cycle, rounded down
  function automatic contract_t contract(real peak_t, real peak_tau, real sust_t, real sust_tau,
                                         real byte_t = 0.0, real byte_tau = 0.0);
    contract_t c;
    c.peak_t   = longint'($floor(peak_t * 256.0));
    c.peak_tau = longint'($floor(peak_tau * 256.0));
    c.sust_t   = longint'($floor(sust_t * 256.0));
    c.sust_tau = longint'($floor(sust_tau * 256.0));
    c.byte_t   = longint'($floor(byte_t * 256.0));
    c.byte_tau = longint'($floor(byte_tau * 256.0));
    return c;
  endfunction

  function automatic longint mbs(contract_t c);
    return 1 + c.sust_tau / (c.sust_t - c.peak_t);
  endfunction

  function automatic real cycles(longint value);
    return real'(value) / 256.0;
  endfunction

  // COMMAND GCRA, VIRTUAL SCHEDULING
  typedef struct {
    longint increment;
    longint limit;
    longint tat;
    bit     started;
  } gcra_t;

  function automatic gcra_t gcra_new(longint increment, longint limit);
    gcra_t g;
    g.increment = increment;
    g.limit = limit;
    g.tat = 0;
    g.started = 1'b0;
    return g;
  endfunction

  function automatic bit gcra_conforms(gcra_t g, longint now);
    if (g.increment == 0 || !g.started) return 1'b1;
    return now >= g.tat - g.limit;
  endfunction

  function automatic void gcra_take(ref gcra_t g, input longint now);
    if (g.increment == 0) return;
    if (!g.started || g.tat < now) g.tat = now;
    g.tat += g.increment;
    g.started = 1'b1;
  endfunction

  // BYTE GCRA WITH RESERVATION
  // An admitted command counts as a maximum transfer until its charge is applied.
  typedef struct {
    longint increment;
    longint limit;
    longint tat;
    longint uncharged;
    bit     started;
  } byte_gcra_t;

  function automatic byte_gcra_t byte_gcra_new(longint increment, longint limit);
    byte_gcra_t b;
    b.increment = increment;
    b.limit = limit;
    b.tat = 0;
    b.uncharged = 0;
    b.started = 1'b0;
    return b;
  endfunction

  function automatic bit byte_conforms(byte_gcra_t b, longint now);
    longint base;
    if (b.increment == 0) return 1'b1;
    base = (b.started && b.tat > now) ? b.tat : now;
    return base + b.uncharged * MAX_UNITS * b.increment - b.limit <= now;
  endfunction

  function automatic void byte_admit(ref byte_gcra_t b);
    b.uncharged++;
  endfunction

  function automatic void byte_charge(ref byte_gcra_t b, input longint now, input longint length);
    if (!b.started || b.tat < now) b.tat = now;
    b.tat += length * b.increment;
    b.started = 1'b1;
    b.uncharged--;
  endfunction

  // Fastest rate a source on whole cycles gets from both command GCRAs, one command at a time.
  function automatic real greedy_rate(contract_t c, int unsigned commands);
    gcra_t  peak;
    gcra_t  sust;
    longint now;
    longint first;
    peak  = gcra_new(c.peak_t, c.peak_tau);
    sust  = gcra_new(c.sust_t, c.sust_tau);
    now   = 0;
    first = 0;
    for (int unsigned n = 0; n < commands; n++) begin
      longint earliest;
      earliest = now;
      if (peak.increment != 0 && peak.started && peak.tat - peak.limit > earliest)
        earliest = peak.tat - peak.limit;
      if (sust.increment != 0 && sust.started && sust.tat - sust.limit > earliest)
        earliest = sust.tat - sust.limit;
      now = ((earliest + ONE_CYCLE - 1) / ONE_CYCLE) * ONE_CYCLE;

      // the first commands ride the burst tolerance, so the rate is taken from a quarter on
      if (n == commands / 4) first = now;
      gcra_take(peak, now);
      gcra_take(sust, now);
    end
    return real'(commands - 1 - commands / 4) * 256.0 / real'(now - first);
  endfunction

  // WINDOW BOUND
  // Entries i..j with weights W fit GCRA(T, tau) exactly when
  // x_j >= max over i < j of x_i - tau, where x_k = t_k - T * (weight before entry k).
  typedef struct {
    longint increment;
    longint limit;
    longint weight;
    longint max_x;
    longint worst;      // smallest margin seen, 1/256 cycle
    bit     any;
  } window_t;

  function automatic window_t window_new(longint increment, longint limit);
    window_t w;
    w.increment = increment;
    w.limit = limit;
    w.weight = 0;
    w.max_x = 0;
    w.worst = longint'(64'h3FFF_FFFF_FFFF_FFFF);
    w.any = 1'b0;
    return w;
  endfunction

  // adds one entry of the given weight and returns its margin against the bound
  function automatic longint window_add(ref window_t w, input longint now, input longint weight);
    longint x;
    longint margin;
    x = now - w.weight * w.increment;
    margin = w.any ? x - (w.max_x - w.limit) : 0;
    if (w.any && margin < w.worst) w.worst = margin;
    if (!w.any || x > w.max_x) w.max_x = x;
    w.any = 1'b1;
    w.weight += weight;
    return margin;
  endfunction

  // TRAFFIC TABLES
  // Both the host model and the monitor draw an entry's length from these.
  typedef enum int unsigned {
    UNITS_FIXED,
    UNITS_MIXED
  } units_mode_e;

  units_mode_e queue_units_mode[NUM_QUEUES];
  int unsigned queue_units_value[NUM_QUEUES];
  int unsigned queue_group[NUM_QUEUES];

  localparam int unsigned MIXED_CHOICES = 8;
  localparam int unsigned MIXED_UNITS[MIXED_CHOICES] = '{0, 1, 8, 16, 64, 256, 1024, 2048};

  function automatic int unsigned entry_units(int unsigned queue, longint index);
    longint unsigned mix;
    if (queue_units_mode[queue] == UNITS_FIXED) return queue_units_value[queue];
    mix = 64'(index) * 64'h9E37_79B9_7F4A_7C15 + 64'(queue) * 64'hC2B2_AE3D;
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hBF58_476D_1CE4_E5B9;
    mix = mix ^ (mix >> 32);
    return MIXED_UNITS[int'(mix%64'(MIXED_CHOICES))];
  endfunction

endpackage
