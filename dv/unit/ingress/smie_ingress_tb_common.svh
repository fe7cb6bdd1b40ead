// included into the ingress and downstream port testbenches, which declare clk, cycle, errors
// and TIMEOUT

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_NEVER
} ready_mode_e;

// +stop_at_failure ends the run at the first failing check, for planted-fault runs
bit stop_at_failure = $test$plusargs("stop_at_failure");

function automatic void check(input bit condition, input string what);
  if (!condition) begin
    errors++;
    $display("FAIL cycle %0d: %s", cycle, what);
    if (stop_at_failure) $fatal(1, "stopped at the first failing check");
  end
endfunction

function automatic logic [DATA_W-1:0] pattern(input int unsigned seed);
  logic [DATA_W-1:0] value;
  for (int w = 0; w < DATA_W / 32; w++) begin
    value[32*w+:32] = seed * 32'h9e37_79b9 + w * 32'h0101_0101 + 32'h5a5a_0000;
  end
  return value;
endfunction

function automatic logic ready_value(input ready_mode_e mode);
  case (mode)
    READY_ALWAYS: return 1'b1;
    READY_RANDOM: return 1'($urandom_range(0, 1));
    default:      return 1'b0;
  endcase
endfunction

task automatic wait_cycles(input int unsigned count);
  repeat (count) @(posedge clk);
endtask

// a wait that passed its bound fails with its name, bound and start
function automatic void check_wait(input bit ended, input string name, input int unsigned start);
  check(ended, $sformatf(
        "%s: not over within its bound of %0d cycles from cycle %0d", name, TIMEOUT, start));
endfunction

// holds valid, raised by the caller after a falling edge, until the rising edge that takes it
task automatic handshake(ref logic valid, const ref logic ready, input string name);
  int unsigned start;
  start = cycle;
  #1;
  while (!ready && (cycle - start) < TIMEOUT) begin
    @(negedge clk);
    #1;
  end
  check_wait(ready, name, start);
  @(posedge clk);
  #1;
  valid = 1'b0;
endtask
