// Host, fetch, parse and completion models around the queue arbiter and the regulators.
module reg_arb_env
  import okn_pkg::*;
  import reg_arb_model_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL AND CONFIGURATION
    output logic       ctrl_all_run,
    output logic       ctrl_all_clear,
    output logic       ctrl_arb_wrr,
    output logic       ctrl_all_qcfg_valid,
    output queue_cfg_t ctrl_all_qcfg,
    output arb_cfg_t   mbx_arb_cfg,
    output logic       mbx_reg_cfg_valid,
    output group_cfg_t mbx_reg_cfg,

    // DOORBELLS AND EVENTS
    output logic                       bar_arb_db_valid,
    input  logic                       arb_bar_db_ready,
    output doorbell_t                  bar_arb_db,
    input  logic                       arb_mbx_event_valid,
    output logic                       mbx_arb_event_ready,
    input  fw_event_t                  arb_mbx_event,
    output qptr_t     [NUM_QUEUES-1:0] cpl_arb_cq_tail,

    // ADMISSION, FETCH, PARSE AND COMPLETION
    input  logic         arb_fetch_admit_valid,
    input  admit_t       arb_fetch_admit,
    output logic         fetch_arb_fetched_valid,
    output fetched_t     fetch_arb_fetched,
    output logic         parse_arb_charge_valid,
    output charge_t      parse_arb_charge,
    output logic         cpl_all_release_valid,
    output tag_release_t cpl_all_release,
    output qid_t         mbx_arb_stat_qid
);

  localparam longint QUEUE_ENTRIES = 4096;
  localparam longint PAGE_ENTRIES = longint'(PAGE_BYTES) / longint'(SQE_BYTES);
  localparam longint FETCH_LIMIT = longint'(MAX_FETCH_ENTRIES);
  localparam longint FETCH_ISSUE_DELAY = 3;  // admission to read issue

  // MODEL STATE
  longint host_target[NUM_QUEUES];  // entries the host submits, -1 for no end
  longint rung[NUM_QUEUES];  // tail as rung, counted from the start
  longint admitted[NUM_QUEUES];
  longint fetched[NUM_QUEUES];
  longint parsed[NUM_QUEUES];
  longint completed[NUM_QUEUES];
  bit fetch_busy[NUM_QUEUES];
  bit fetch_listed[NUM_QUEUES];
  bit sq_ring_wanted[NUM_QUEUES];
  bit cq_ring_wanted[NUM_QUEUES];
  longint cq_tail[NUM_QUEUES];
  longint cq_head[NUM_QUEUES];
  int unsigned latency_min[NUM_QUEUES];
  int unsigned latency_max[NUM_QUEUES];
  longint wake_at[NUM_QUEUES];  // doorbell that found the queue empty
  bit wake_armed[NUM_QUEUES];
  longint wake_latency[NUM_QUEUES];

  bit page_split;  // +NO_PAGE_SPLIT lets a read cross a page, for diagnosis only
  int unsigned parse_delay;
  int unsigned cpl_delay;
  longint backlog_margin;
  longint now;
  longint doorbells_sent;
  int unsigned errors;
  string first_error;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("[%0d] ERROR env: %s", now, message);
  endfunction

  // WORK QUEUES
  typedef struct {
    longint      due;
    int unsigned queue;
  } timed_queue_t;

  typedef struct {
    longint      due;
    int unsigned queue;
    longint      first;
    longint      count;
  } read_t;

  typedef struct {
    longint      due;
    int unsigned queue;
    longint      index;
    bit          last;
  } sqe_t;

  typedef struct {
    int unsigned queue;
    bit          is_cq;
  } ring_t;

  timed_queue_t ready_list    [$];
  read_t        reads         [$];
  sqe_t         sqes          [$];
  timed_queue_t completions   [$];
  ring_t        rings         [$];
  longint       parse_free_at;
  int unsigned  tag_next;

  initial begin
    ctrl_all_run = 1'b0;
    ctrl_all_clear = 1'b0;
    ctrl_arb_wrr = 1'b0;
    ctrl_all_qcfg_valid = 1'b0;
    ctrl_all_qcfg = '0;
    mbx_arb_cfg = '0;
    mbx_arb_cfg.burst = 3'd7;
    mbx_reg_cfg_valid = 1'b0;
    mbx_reg_cfg = '0;
    mbx_arb_event_ready = 1'b1;
    mbx_arb_stat_qid = '0;
    cpl_arb_cq_tail = '0;
    page_split = !$test$plusargs("NO_PAGE_SPLIT");
    parse_delay = 6;
    cpl_delay = 20;
    backlog_margin = 64;
    now = 0;
    doorbells_sent = 0;
    errors = 0;
    first_error = "";
    parse_free_at = 0;
    tag_next = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      host_target[q] = 0;
      rung[q] = 0;
      admitted[q] = 0;
      fetched[q] = 0;
      parsed[q] = 0;
      completed[q] = 0;
      fetch_busy[q] = 1'b0;
      fetch_listed[q] = 1'b0;
      sq_ring_wanted[q] = 1'b0;
      cq_ring_wanted[q] = 1'b0;
      cq_tail[q] = 0;
      cq_head[q] = 0;
      latency_min[q] = 50;
      latency_max[q] = 50;
      wake_at[q] = 0;
      wake_armed[q] = 1'b0;
      wake_latency[q] = -1;
    end
  end

  // CONFIGURATION WRITES
  task automatic queue_command(input queue_cfg_t cfg);
    @(posedge clk);
    ctrl_all_qcfg_valid <= 1'b1;
    ctrl_all_qcfg <= cfg;
    @(posedge clk);
    ctrl_all_qcfg_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // one CQ per SQ, both with 4096 entries
  task automatic create_queue(input int unsigned queue, input int unsigned group,
                              input int unsigned host_min, input int unsigned host_max);
    queue_cfg_t cfg;
    cfg = '0;
    cfg.op = QOP_CREATE;
    cfg.qid = qid_t'(queue);
    cfg.base_page = page_num_t'(queue * 16);
    cfg.size = qptr_t'(QUEUE_ENTRIES - 1);
    cfg.is_cq = 1'b1;
    cfg.vector = vec_t'(queue);
    queue_command(cfg);
    cfg.is_cq = 1'b0;
    cfg.base_page = page_num_t'(queue * 16 + 8);
    cfg.prio = PRIO_MEDIUM;
    cfg.cqid = qid_t'(queue);
    cfg.group = group_t'(group);
    queue_command(cfg);
    queue_group[queue] = group;
    latency_min[queue] = host_min;
    latency_max[queue] = host_max;
  endtask

  task automatic group_param(input int unsigned group, input group_param_e param,
                             input longint value);
    @(posedge clk);
    mbx_reg_cfg_valid <= 1'b1;
    mbx_reg_cfg.group <= group_t'(group);
    mbx_reg_cfg.param <= param;
    mbx_reg_cfg.value <= RATE_W'(value);
    @(posedge clk);
    mbx_reg_cfg_valid <= 1'b0;
  endtask

  task automatic set_contract(input int unsigned group, input contract_t c);
    group_param(group, GP_T_PEAK, c.peak_t);
    group_param(group, GP_TAU_PEAK, c.peak_tau);
    group_param(group, GP_T_SUST, c.sust_t);
    group_param(group, GP_TAU_SUST, c.sust_tau);
    group_param(group, GP_T_BYTE, c.byte_t);
    group_param(group, GP_TAU_BYTE, c.byte_tau);
  endtask

  task automatic start_run();
    @(posedge clk);
    ctrl_all_run <= 1'b1;
  endtask

  // HOST SUBMISSION
  function automatic longint ring_limit(int unsigned q);
    longint limit;
    limit = parsed[q] + QUEUE_ENTRIES - 1;
    if (admitted[q] + backlog_margin < limit) limit = admitted[q] + backlog_margin;
    if (host_target[q] >= 0 && host_target[q] < limit) limit = host_target[q];
    return limit;
  endfunction

  function automatic void want_sq_ring(int unsigned q);
    if (!sq_ring_wanted[q] && ring_limit(q) > rung[q]) begin
      rings.push_back('{queue: q, is_cq: 1'b0});
      sq_ring_wanted[q] = 1'b1;
    end
  endfunction

  function automatic void want_cq_ring(int unsigned q);
    if (!cq_ring_wanted[q]) begin
      rings.push_back('{queue: q, is_cq: 1'b1});
      cq_ring_wanted[q] = 1'b1;
    end
  endfunction

  function automatic void submit(int unsigned q, longint count);
    if (host_target[q] < 0) host_target[q] = rung[q];
    host_target[q] += count;
    want_sq_ring(q);
  endfunction

  function automatic void keep_backlogged(int unsigned q);
    host_target[q] = -1;
    want_sq_ring(q);
  endfunction

  function automatic void stop_submitting(int unsigned q);
    host_target[q] = rung[q];
  endfunction

  function automatic bit drained(int unsigned q);
    return host_target[q] >= 0 && rung[q] == host_target[q] && admitted[q] == rung[q] &&
        completed[q] == rung[q] && !fetch_busy[q];
  endfunction

  function automatic longint host_latency(int unsigned q);
    if (latency_max[q] <= latency_min[q]) return longint'(latency_min[q]);
    return longint'(latency_min[q]) + longint'($urandom % (latency_max[q] - latency_min[q] + 1));
  endfunction

  function automatic void list_for_fetch(int unsigned q);
    ready_list.push_back('{due: now + FETCH_ISSUE_DELAY, queue: q});
    fetch_listed[q] = 1'b1;
  endfunction

  // reads complete out of order, so they are kept sorted by return time
  function automatic void add_read(read_t r);
    int unsigned pos;
    pos = reads.size();
    while (pos > 0 && reads[pos-1].due > r.due) pos--;
    reads.insert(pos, r);
  endfunction

  // CYCLE MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      bar_arb_db_valid <= 1'b0;
      fetch_arb_fetched_valid <= 1'b0;
      parse_arb_charge_valid <= 1'b0;
      cpl_all_release_valid <= 1'b0;
    end else begin
      now++;

      // admissions
      if (arb_fetch_admit_valid) begin
        int unsigned q;
        longint count;
        q = int'(arb_fetch_admit.qid);
        count = longint'(arb_fetch_admit.count);
        if (q == 0 || q >= NUM_QUEUES || count == 0 || count > FETCH_LIMIT) begin
          fail($sformatf("admission of %0d entries on queue %0d", count, q));
        end else begin
          admitted[q] += count;
          if (admitted[q] > rung[q])
            fail($sformatf("queue %0d admitted %0d past its tail %0d", q, admitted[q], rung[q]));
          if (admitted[q] - fetched[q] > FETCH_LIMIT)
            fail($sformatf("queue %0d has %0d admitted and unfetched", q, admitted[q] - fetched[q]
                 ));
          if (wake_armed[q]) begin
            wake_latency[q] = now - 1 - wake_at[q];
            wake_armed[q]   = 1'b0;
          end
          if (!fetch_busy[q] && !fetch_listed[q]) list_for_fetch(q);
          want_sq_ring(q);
        end
      end

      // fetch issue, one read a cycle
      fetch_arb_fetched_valid <= 1'b0;
      if (ready_list.size() != 0 && ready_list[0].due <= now) begin
        timed_queue_t ready;
        int unsigned  q;
        longint       count;
        ready = ready_list.pop_front();
        q = ready.queue;
        fetch_listed[q] = 1'b0;
        count = admitted[q] - fetched[q];
        if (count > FETCH_LIMIT) count = FETCH_LIMIT;
        if (page_split && count > PAGE_ENTRIES - fetched[q] % PAGE_ENTRIES)
          count = PAGE_ENTRIES - fetched[q] % PAGE_ENTRIES;
        if (count > 0 && !fetch_busy[q]) begin
          read_t r;
          fetch_arb_fetched_valid <= 1'b1;
          fetch_arb_fetched.qid   <= qid_t'(q);
          fetch_arb_fetched.count <= admit_cnt_t'(count);
          r.due   = now + host_latency(q);
          r.queue = q;
          r.first = fetched[q];
          r.count = count;
          add_read(r);
          fetched[q] += count;
          fetch_busy[q] = 1'b1;
        end
      end

      // read data, two beats an SQE
      if (reads.size() != 0 && reads[0].due <= now && parse_free_at <= now) begin
        read_t r;
        r = reads.pop_front();
        for (longint i = 0; i < r.count; i++) begin
          sqes.push_back('{due: now + longint'(parse_delay) + 2 * i, queue: r.queue,
                         index: r.first + i, last: i == r.count - 1});
        end
        parse_free_at = now + 2 * r.count;
      end

      // parse finishes an SQE and charges it
      parse_arb_charge_valid <= 1'b0;
      if (sqes.size() != 0 && sqes[0].due <= now) begin
        sqe_t s;
        int unsigned q;
        s = sqes.pop_front();
        q = s.queue;
        parsed[q]++;
        parse_arb_charge_valid <= 1'b1;
        parse_arb_charge.qid <= qid_t'(q);
        parse_arb_charge.length_units <= units_t'(entry_units(q, s.index));
        completions.push_back('{due: now + longint'(cpl_delay), queue: q});
        if (s.last) begin
          fetch_busy[q] = 1'b0;
          if (admitted[q] > fetched[q] && !fetch_listed[q]) list_for_fetch(q);
        end
        want_sq_ring(q);
      end

      // completion posts the CQE and frees the tag
      cpl_all_release_valid <= 1'b0;
      if (completions.size() != 0 && completions[0].due <= now) begin
        timed_queue_t c;
        int unsigned  q;
        c = completions.pop_front();
        q = c.queue;
        cq_tail[q] = (cq_tail[q] + 1) % QUEUE_ENTRIES;
        cpl_arb_cq_tail[q] <= qptr_t'(cq_tail[q]);
        cpl_all_release_valid <= 1'b1;
        cpl_all_release.tag <= cmd_tag_t'(tag_next);
        cpl_all_release.sqid <= qid_t'(q);
        tag_next = (tag_next + 1) % MAX_CMD_TAGS;
        completed[q]++;
        want_cq_ring(q);
      end

      // doorbells, one a cycle while ready, stale requests skipped
      bar_arb_db_valid <= 1'b0;
      while (arb_bar_db_ready && rings.size() != 0) begin
        ring_t r;
        int unsigned q;
        r = rings.pop_front();
        q = r.queue;
        if (r.is_cq) begin
          cq_ring_wanted[q] = 1'b0;
          if (cq_head[q] != cq_tail[q]) begin
            cq_head[q] = cq_tail[q];
            bar_arb_db_valid <= 1'b1;
            bar_arb_db.is_cq <= 1'b1;
            bar_arb_db.qid   <= qid_t'(q);
            bar_arb_db.value <= DB_VALUE_W'(cq_head[q]);
            doorbells_sent++;
            break;
          end
        end else begin
          longint limit;
          sq_ring_wanted[q] = 1'b0;
          limit = ring_limit(q);
          if (limit > rung[q]) begin
            if (rung[q] == admitted[q] && !wake_armed[q]) begin
              wake_at[q] = now;
              wake_armed[q] = 1'b1;
            end
            rung[q] = limit;
            bar_arb_db_valid <= 1'b1;
            bar_arb_db.is_cq <= 1'b0;
            bar_arb_db.qid   <= qid_t'(q);
            bar_arb_db.value <= DB_VALUE_W'(rung[q] % QUEUE_ENTRIES);
            doorbells_sent++;
            break;
          end
        end
      end

      if (arb_mbx_event_valid)
        fail($sformatf(
             "unexpected firmware event kind %0d data %0h", arb_mbx_event.kind, arb_mbx_event.data
             ));
    end
  end

endmodule
