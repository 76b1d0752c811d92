// Shared steps of the top-level tests


localparam int INJECT_BURST = 0;
localparam int INJECT_SILENT = 1;
localparam int INJECT_FLIP = 2;
localparam int INJECT_ALIGN_CODE = 3;

rng_c test_rng;

function automatic string inject_name(input int fault);
  case (fault)
    INJECT_BURST: return "burst";
    INJECT_SILENT: return "silent byte";
    INJECT_ALIGN_CODE: return "K28.1 code violation";
    default: return "bit flip";
  endcase
endfunction

// Pick a byte that the silent fault may change in a word of this kind
function automatic int silent_byte_for(input word_kind_e kind);
  if (kind == KIND_DATA) return test_rng.below(4);
  if (kind == KIND_END) return 2 + test_rng.below(2);
  return 1 + test_rng.below(3);
endfunction

// Steps compiled once, for the same reason as the bench class
class steps_c;

  // Wait until a lane model can take a new fault
  task automatic wait_fault_idle(input int direction, input int lane);
    bench.run_link(2);
    while (!u_link.fault_idle[direction][lane]) bench.run_link(1);
  endtask

  // Arm one fault and wait until the damaged word reaches the receive port
  task automatic inject(input int direction, input int lane, input int fault,
                        input word_kind_e kind, input int data_index, input int amount,
                        input int max_wait, output bit hit, output realtime damage_time,
                        output realtime hit_time);
    realtime start;
    wait_fault_idle(direction, lane);
    case (fault)
      INJECT_BURST: u_link.burst(direction, lane, amount, kind, data_index);
      INJECT_SILENT: u_link.silent_byte(direction, lane, amount, kind, data_index);
      INJECT_ALIGN_CODE: u_link.align_code(direction, lane, kind, data_index, amount);
      default: u_link.flip_bits(direction, lane, amount, 4, kind, data_index);
    endcase
    bench.run_link(3);
    start = now();
    hit   = 1'b1;
    while (!u_link.damage_seen[direction][lane]) begin
      if (link_cycles(start, now()) > max_wait) begin
        u_link.cancel(direction, lane);

        // Let a word hit just before the cancel reach the port, so that its damage is measured
        // as this fault's and never taken for the next one's
        start = now();
        while (!u_link.damage_seen[direction][lane] && link_cycles(start, now()) < 128)
          bench.run_link(1);
        if (!u_link.damage_seen[direction][lane]) begin
          hit = 1'b0;
          return;
        end
        break;
      end
      bench.run_link(1);
    end
    damage_time = u_link.damage_time[direction][lane];
    hit_time = u_link.hit_time[direction][lane];
  endtask

  // Inject and fail when the word kind never comes by
  task automatic inject_or_fail(input int direction, input int lane, input int fault,
                                input word_kind_e kind, input int data_index, input int amount,
                                output realtime damage_time);
    bit hit;
    realtime hit_time;
    inject(direction, lane, fault, kind, data_index, amount, 60000, hit, damage_time, hit_time);
    if (!hit)
      fail($sformatf("%s on %s, %s lane %0d: no such word within 60000 link cycles",
                     inject_name(fault), kind.name(), direction == AB ? "A to B" : "B to A", lane));
    $display("  %s (%0d) on %s, %s lane %0d: damaged word at the receiving port at link cycle %0d",
             inject_name(fault), amount, kind.name(), direction == AB ? "A to B" : "B to A", lane,
             link_cycles(0, damage_time));
  endtask

  task automatic finish_traffic(input string what, input realtime start);
    bench.stop_traffic();
    bench.wait_delivered(what);
    bench.print_traffic(start);
    bench.check_credit_returned();
  endtask

  task automatic check_both(input expected_t expected_a, input expected_t expected_b);
    counters_t counters;
    bench.check_counters(END_A, expected_a, counters);
    bench.check_counters(END_B, expected_b, counters);
    env.report_mismatches("statistics");
  endtask

  // Wait for broadcast messages in flight, then compare losses with BCAST_DROP
  task automatic settle_broadcast(output int lost[ENDS]);
    realtime start;
    start = now();
    while ((env.sb.bc_expected[END_A].size() > 0 || env.sb.bc_expected[END_B].size() > 0) &&
           link_cycles(start, now()) < 3000)
      bench.run_link(16);
    for (int e = 0; e < ENDS; e++) begin
      lost[e] = bc_lost(e);
      $display("  broadcast %s to %s: %0d sent, %0d delivered, %0d lost", end_name(e),
               end_name(1 - e), env.sb.bc_sent[e], env.sb.bc_delivered[e], lost[e]);
    end
  endtask

  // Commit one register value at both ends and wait until each commit is done
  task automatic commit_both(input logic [11:0] address, input logic [31:0] value);
    logic [31:0] status;
    realtime start;
    for (int e = 0; e < ENDS; e++) begin
      bench.apb_write(e, address, value);
      bench.apb_write(e, REG_COMMIT, 1);
      start = now();
      do begin
        bench.run_link(8);
        bench.apb_read(e, REG_COMMIT_STATUS, status);
      end while (status[1:0] == 2'd1 && link_cycles(start, now()) < 5000);
      if (status[1:0] != 2'd2)
        fail($sformatf("end %s COMMIT_STATUS %0d after committing 0x%03x", end_name(e),
                       status[1:0], address));
    end
  endtask

endclass

steps_c steps = new;

task automatic wait_fault_idle(input int direction, input int lane);
  steps.wait_fault_idle(direction, lane);
endtask

task automatic inject(input int direction, input int lane, input int fault, input word_kind_e kind,
                      input int data_index, input int amount, input int max_wait, output bit hit,
                      output realtime damage_time, output realtime hit_time);
  steps.inject(direction, lane, fault, kind, data_index, amount, max_wait, hit, damage_time,
               hit_time);
endtask

task automatic inject_or_fail(input int direction, input int lane, input int fault,
                              input word_kind_e kind, input int data_index, input int amount,
                              output realtime damage_time);
  steps.inject_or_fail(direction, lane, fault, kind, data_index, amount, damage_time);
endtask

task automatic finish_traffic(input string what, input realtime start);
  steps.finish_traffic(what, start);
endtask

task automatic check_both(input expected_t expected_a, input expected_t expected_b);
  steps.check_both(expected_a, expected_b);
endtask

task automatic settle_broadcast(output int lost[ENDS]);
  steps.settle_broadcast(lost);
endtask

task automatic commit_both(input logic [11:0] address, input logic [31:0] value);
  steps.commit_both(address, value);
endtask

// Many single errors in one error window would disconnect the lane, so raise the threshold
task automatic raise_error_threshold();
  steps.commit_both(REG_ERROR_CFG, {8'd0, 8'd255, 16'(ERROR_WINDOW)});
  $display("ERROR_THRESHOLD set to 255 at both ends");
endtask
