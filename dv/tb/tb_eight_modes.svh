// eight_modes: slack held at one tile walks eight.txt up one mode per decision into mode 7 and back to mode 0

localparam int EightTop = 7;
localparam int EightHold = 3;

task automatic test_eight_modes();
  tb_image image;
  tb_image other;
  tb_image images[$];
  int tile;
  int missing;
  int top_cycles = 0;
  int top_messages = 0;
  int modes_seen = 0;
  bit seen_mode[NumModes];
  longint first;
  longint raise_cycle;
  longint clear_cycle;
  longint last;
  longint top_first = -1;
  logic [31:0] value;

  arm_watchdog(600000);
  agree_bring_up(case_path("IMAGE", "eight.txt"), "", image, other);
  if (image == null) return;
  first = current_cycle() + 2;
  raise_cycle = first + 1;
  clear_cycle = raise_cycle + EightTop + EightHold;
  last = clear_cycle + 5;
  arm_watchdog(longint'(last - first + 10) * image.cycle_len + 300000);
  images.push_back(image);
  start_traffic(images);
  fork
    agree_track(first - 1, last + 1);
  join_none

  // slack from the middle of one cycle, cleared after mode 7 has run for a few cycles
  tile = random_tile(-1, -1);
  wait_planned(raise_cycle);
  raise_event(tile, CtxSlack, tick_now(raise_cycle, image.cycle_len / 2));
  wait_planned(clear_cycle);
  raise_event(tile, 0, tick_now(clear_cycle, image.cycle_len / 2));
  wait_until_now(tick_now(last + 2, 10));
  stop_traffic();

  // the model's mode sequence must have reached mode 7 and left it, every cycle of it checked
  foreach (seen_mode[m]) seen_mode[m] = 0;
  for (longint c = first; c <= last; c++) begin
    if (!seen_mode[plan_mode[c]]) modes_seen++;
    seen_mode[plan_mode[c]] = 1;
    if (plan_mode[c] == EightTop) begin
      if (top_first < 0) top_first = c;
      top_cycles++;
      top_messages += image.msgs[EightTop].size();
    end
  end
  if (modes_seen != NumModes) fail($sformatf("the network ran %0d of the %0d modes", modes_seen, NumModes));
  if (top_cycles < EightHold) fail($sformatf("mode %0d ran for %0d cycles, %0d expected", EightTop, top_cycles, EightHold));
  if (plan_mode[last] != 0) fail($sformatf("mode %0d in cycle %0d after slack cleared", plan_mode[last], last));
  if (checked_cycles < int'(last - first))
    fail($sformatf("%0d cycles checked, %0d expected", checked_cycles, last - first));
  note($sformatf("modes 0 to 7 run, mode %0d from cycle %0d for %0d cycles (%0d messages on their ticks)", EightTop,
                 top_first, top_cycles, top_messages));
  note($sformatf("%0d cycles checked, %0d messages matched on their ticks", checked_cycles, checked_messages));
  scoreboard.report(image, missing);
  note($sformatf("%0d RX samples, %0d sole messages of a buffer never sampled", scoreboard.samples, missing));
  apb.read_ok(RegTileRunning, value);
  if (value[15:0] != 16'hFFFF) fail($sformatf("TILE_RUNNING 0x%04h at the end", value[15:0]));
  agree_health(16'h0000);
endtask

initial begin
  wait (test_go);
  if (test_name == "eight_modes") begin
    test_matched++;
    test_eight_modes();
    test_done = 1'b1;
  end
end
