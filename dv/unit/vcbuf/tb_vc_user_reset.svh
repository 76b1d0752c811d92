// User reset placed against a link reset

// Reset the user domain a number of link cycles after a link-domain reset ends
// With in_reset set the cycles count from the start of the link reset
// instead, so that the two resets overlap. The time of the first user edge
// that samples the reset is kept, and so is every settle start of the link
// side, to place the one against the other. The including testbench supplies
// user_reset_asserted, called in the cycle the reset is driven, and
// user_reset_released, which returns once the buffer is ready for traffic.
realtime user_reset_time;
realtime link_release_time;
realtime settle_times[$];
bit user_reset_done;

always @(posedge link_clk) begin
  if (link_rst_n && u_dut.link_settle_start) settle_times.push_back($realtime);
end

task automatic user_reset_after_link(int cycles_after, bit in_reset = 1'b0);
  user_reset_done = 1'b0;
  wait (!link_rst_n);
  if (!in_reset) wait (link_rst_n);
  @(posedge link_clk);
  link_release_time = $realtime;
  repeat (cycles_after) @(posedge link_clk);
  @(posedge user_clk);
  user_rst_n <= 1'b0;
  user_reset_asserted();
  @(posedge user_clk);
  user_reset_time = $realtime;
  repeat (3 + $urandom_range(20)) @(posedge user_clk);
  user_rst_n <= 1'b1;
  user_reset_released();
  user_reset_done = 1'b1;
endtask

// Link cycles from the first settle start after the link reset to the user reset
// Negative when the user reset came first.
function automatic int user_reset_from_settle();
  foreach (settle_times[i]) begin
    if (settle_times[i] > link_release_time) begin
      return $floor((user_reset_time - settle_times[i]) / 12.8);
    end
  end
  return -1000;
endfunction
