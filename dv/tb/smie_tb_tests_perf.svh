class smie_throughput_random_test extends smie_top_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  task run();
    real rate;
    longint span;
    for (int s = 1; s < 9; s++) begin
      env.setup_slot(s, s % 8, 4, 24, 12);
      back_wide(s);
    end
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);
    env.sb.first_arrival = -1;
    env.sb.arrivals = 0;
    env.sb.turnaround_count = '{0, 0};
    env.sb.turnaround_sum = '{0, 0};
    env.sb.turnaround_max = '{0, 0};

    // half full-line writes, half reads, each port over two slots
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 5000; i++) begin
        int slot = 2 * p + 1 + $urandom_range(1);
        int id = $urandom_range(31);
        if ($urandom_range(1) != 0) void'(env.write(p, slot, wide_line(slot), id));
        else void'(env.read(p, slot, wide_line(slot), id));
      end
    end
    env.wait_idle();

    span = env.sb.last_answer - env.sb.first_arrival + 1;
    rate = 20000.0 / real'(span);
    $display("%s: requests accepted at %0.3f per cycle", name,
             real'(env.sb.arrivals) / real'(env.sb.last_arrival - env.sb.first_arrival + 1));
    $display("%s: downstream peak %0d reads and %0d writes in flight", name,
             env.ddr.max_rd_inflight, env.ddr.max_wr_inflight);
    env.print_turnaround(name);
    $display("%s: 20000 lines in %0d cycles, %0.3f lines per cycle (target at least 0.95)", name,
             span, rate);
    if (rate < 0.95) env.error($sformatf("throughput %0.3f below 0.95 lines per cycle", rate));
    finish();
  endtask
endclass

class smie_hot_line_test extends smie_top_test;
  smie_line_addr_t hot;
  bit              hot_on;
  longint          hot_done;
  int              hot_outstanding = 2;
  int              window = 4000;

  function new(string name);
    super.new(name);
    max_cycles = 100000;
  endfunction

  function void offer(int port);
    smie_line_addr_t line;
    do line = wide_line(1); while (line == hot);
    if ($urandom_range(1) != 0) void'(env.write(port, 1, line, $urandom_range(31)));
    else void'(env.read(port, 1, line, $urandom_range(31)));
  endfunction

  // full writes of one line, each issued as soon as an earlier one is answered, on an id of
  // their own so that no other request waits for them in id order
  task hot_writer();
    smie_axi_item items[$];
    while (hot_on) begin
      while (items.size() > 0 && items[0].resp_done) begin
        void'(items.pop_front());
        hot_done++;
      end
      while (items.size() < hot_outstanding) items.push_back(env.write(0, 1, hot, 255));
      env.cycles(1);
    end
  endtask

  // reads and writes of the other lines answered in one window
  task measure(output longint reads, output longint writes, output longint hot_writes);
    longint read_start = env.sb.turnaround_count[0];
    longint write_start = env.sb.turnaround_count[1];
    longint hot_start = hot_done;
    env.cycles(window);
    hot_writes = hot_done - hot_start;
    reads = env.sb.turnaround_count[0] - read_start;
    writes = env.sb.turnaround_count[1] - write_start - hot_writes;
  endtask

  task run();
    longint reads[2], writes[2], hot_writes[2];
    real rate[2];
    real ratio;
    env.setup_slot(1, 1, 4, 32, 16);
    back_wide(1);
    hot = wide_base(1) | 34'h5a5a5;
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);

    // the other lines alone, then with the hot line
    fork
      feed(0);
    join_none
    env.cycles(1000);
    measure(reads[0], writes[0], hot_writes[0]);
    hot_on = 1'b1;
    fork
      hot_writer();
    join_none
    env.cycles(1000);
    measure(reads[1], writes[1], hot_writes[1]);
    hot_on = 1'b0;
    feeding[0] = 1'b0;

    for (int k = 0; k < 2; k++) begin
      rate[k] = real'(reads[k] + writes[k]) / real'(window);
      $display("%s: %s the hot line, %0d reads and %0d writes of other lines, %0d of the hot line in %0d cycles",
               name, k != 0 ? string'("with") : string'("without"), reads[k], writes[k],
               hot_writes[k], window);
    end
    ratio = rate[1] / rate[0];
    $display("%s: other lines at %0.3f lines per cycle with the hot line, %0.3f without, ratio %0.3f (target at least 0.80)",
             name, rate[1], rate[0], ratio);
    if (hot_writes[1] == 0) env.error("the hot line was never written in the window");
    if (ratio < 0.8)
      env.error($sformatf("other lines at %0.3f of their rate without the hot line, below 0.80",
                          ratio));
    finish();
  endtask
endclass
