// The fault kinds (FaultDrop to FaultMisroute) are those of ppn_model_dpi_pkg, shared with the model's fault
// simulation. A sweep run numbers them from zero.
localparam int FaultKinds = 4;

// flits a one-flit transient may pick, TT unless named BE
localparam int PickAny = 0;
localparam int PickHead = 1;
localparam int PickBody = 2;
localparam int PickTail = 3;
localparam int PickBeHead = 4;
localparam int PickBeBody = 5;
localparam int PickBeTail = 6;

// resource ids and the mesh
localparam int NumResources = MaxRes;
localparam int FaultNets = N * NumPorts + N;
localparam int NiNetBase = N * NumPorts;

// registers of the monitor, diagnosis and recovery
localparam logic [31:0] RegEvalTick0 = 32'h070;
localparam logic [31:0] RegEvalTick1 = 32'h074;
localparam logic [31:0] RegDiagRecords = 32'h090;
localparam logic [31:0] RegDiagNamed = 32'h094;
localparam logic [31:0] RegDiagGroup = 32'h098;
localparam logic [31:0] RegDiagSuspSel = 32'h09C;
localparam logic [31:0] RegDiagSusp = 32'h0A0;
localparam logic [31:0] RegFenceSet = 32'h0A4;
localparam logic [31:0] RegFenceClear = 32'h0A8;
localparam logic [31:0] RegFenced0 = 32'h0B0;
localparam logic [31:0] RegFaultCount = 32'h400;
localparam int unsigned IrqFenceRefused = 7;

// fault log classes beyond the monitor results
localparam int LogClassAmbiguous = 5;
localparam int LogClassRefused = 6;
localparam int LogClassManual = 7;

// per-net fault state
bit        fault_armed    [FaultNets];
int        fault_kind     [FaultNets];
longint    fault_from     [FaultNets];
longint    fault_until    [FaultNets];
bit        fault_one_flit [FaultNets];
int        fault_pick     [FaultNets];
bit        fault_holding  [FaultNets];
bit        fault_done     [FaultNets];
bit        fault_forced   [FaultNets];
ppn_flit_t fault_prev     [FaultNets];
ppn_flit_t fault_value    [FaultNets];
int        fault_changed  [FaultNets];
int        fault_lost     [FaultNets];
longint    fault_hit_edge [FaultNets];

// ticks of each NI net read back as driven, and how many of them broke the schedule
longint ni_ticks_checked [N];
longint ni_heads_seen    [N];
int     ni_heads_bad     [N];

// monitor failure results of every tile, seen on the status each tile hands to the register block
bit     fail_watch;
longint fail_first_edge;
longint fail_pulses     [N];

// The C model's prediction for a permanent fault from tick 0 of a cycle, with the default diagnosis settings.
// Localization is followed as the test follows the registers: a name ends it, and a group counts from the first
// evaluation that shows it until a name or another group replaces it.
typedef struct {
  int detect;
  int records;
  int local_cycle;
  int local_kind;
  int named;
  int named_class;
  int group_count;
  int group[3];
  int failures;
  int records_taken;
} model_fault_t;

// Arrival stamps against the eject links. The testbench counts clk_noc cycles since the NoC reset ended, follows
// every TT packet onto each tile's eject link and takes the tick of its tail. The head leaves the destination router
// on i + T_tx + 2R - 1 and the message is published on i + T_tx + 2R + (F - 1) + T_rx, so the publication follows
// the tail by T_rx + 1 ticks.
localparam int TailToPublish = RxDelay + 1;
localparam int StampKeep = 16;

// The forces and the rising-edge monitors see a net's value for tick k with the edge count that TIME_LO calibrates
// to tick k - 1, so a net tick is now_of() of its edge count plus this lead. The eject monitor's sync timing agrees.
localparam int NetTickLead = 1;

typedef struct {
  int     src;
  int     seq;
  int     mode;
  longint tail;
  longint publish;
} stamp_pub_t;

longint     stamp_now;
bit         stamp_on;
int         stamp_offset;
bit         stamp_open      [N];
ppn_head_t  stamp_head      [N];
logic [63:0] stamp_words    [N] [$];
bit         stamp_poisoned  [N];
stamp_pub_t stamp_pubs      [N] [MsgBufs] [$];
longint     stamp_published;
longint     stamp_dropped;
longint     stamp_reads;
longint     stamp_checked;
int         stamp_mismatch;

// Site names, fault effects, the model's prediction and the stamp checks. They are class methods because the
// simulator copies a module's tasks and functions into every place that calls them, and tb_top would grow too big.
class tb_fault_site;
  function automatic int sweep_kind(int index);
    return FaultDrop + index;
  endfunction

  function automatic string fault_kind_name(int kind);
    case (kind)
      FaultDrop: return "drop";
      FaultCorrupt: return "corrupt";
      FaultDelay: return "delay";
      FaultMisroute: return "misroute";
      default: return "?";
    endcase
  endfunction

  function automatic string result_name(int code);
    case (code)
      0: return "good";
      1: return "omission";
      2: return "corruption";
      3: return "delay";
      4: return "misroute";
      LogClassAmbiguous: return "ambiguous";
      LogClassRefused: return "refused";
      LogClassManual: return "manual";
      default: return "?";
    endcase
  endfunction

  // site type of a resource: 0 tile, 1 router, 2 link
  function automatic int res_type(int res);
    if (res < N) return 0;
    if (res < LinkResBase) return 1;
    return 2;
  endfunction

  function automatic string res_type_name(int type_index);
    case (type_index)
      0: return "tile";
      1: return "router";
      default: return "link";
    endcase
  endfunction

  // the sending router and port of a link, -1 if the id is no link
  function automatic void link_ends(int res, output int tile, output int port);
    tile = -1;
    port = -1;
    for (int t = 0; t < N; t++)
      for (int p = 0; p < 4; p++)
        if (mesh_neighbour(Cfg, t, p) != N && link_res_id(Cfg, t, p) == res) begin
          tile = t;
          port = p;
        end
  endfunction

  function automatic string res_name(int res);
    int tile;
    int port;
    if (res < N) return $sformatf("tile %0d", res);
    if (res < LinkResBase) return $sformatf("router %0d", res - RouterResBase);
    link_ends(res, tile, port);
    return $sformatf("link %0d->%0d", tile, mesh_neighbour(Cfg, tile, port));
  endfunction

  // Nets a fault at a resource acts on: router outputs are t * NumPorts + p, NI flits follow. A router misroutes
  // on its inputs, the neighbours' outputs toward it and its own tile's injection, because on its outputs the lowest
  // route code already belongs to the next router.
  function automatic void res_nets(int res, int kind, ref int nets[$]);
    int tile;
    int port;
    nets.delete();
    if (res < N) nets.push_back(NiNetBase + res);
    else if (res < LinkResBase && kind == FaultMisroute) begin
      int router = res - RouterResBase;
      nets.push_back(NiNetBase + router);
      for (int p = 0; p < 4; p++)
        if (mesh_neighbour(Cfg, router, p) != N) nets.push_back(mesh_neighbour(Cfg, router, p) * NumPorts + port_opposite(p));
    end else if (res < LinkResBase) for (int p = 0; p < NumPorts; p++) nets.push_back((res - RouterResBase) * NumPorts + p);
    else begin
      link_ends(res, tile, port);
      if (tile >= 0) nets.push_back(tile * NumPorts + port);
    end
  endfunction

  function automatic ppn_flit_t fault_effect(int kind, ppn_flit_t driven, ppn_flit_t prev);
    ppn_flit_t value = driven;
    case (kind)
      FaultDrop: value.valid = 1'b0;
      FaultCorrupt: if (driven.valid && !driven.head) value.data[0] = ~driven.data[0];
      FaultDelay: value = prev;
      FaultMisroute: if (driven.valid && driven.head) value.data[0] = ~driven.data[0];
      default: ;
    endcase
    return value;
  endfunction

  function automatic bit fault_picks(int pick, ppn_flit_t flit);
    if (flit.valid !== 1'b1) return 0;
    if (pick == PickBeHead) return flit.cls == ClassBe && flit.head;
    if (pick == PickBeBody) return flit.cls == ClassBe && !flit.head && !flit.tail;
    if (pick == PickBeTail) return flit.cls == ClassBe && flit.tail && !flit.head;
    if (flit.cls != ClassTt) return 0;
    case (pick)
      PickHead: return flit.head;
      PickBody: return !flit.head && !flit.tail;
      PickTail: return flit.tail && !flit.head;
      default: return 1;
    endcase
  endfunction

  // One tick of a net: whether to force it, and with what. A one-flit delay holds its flit for one tick, so it acts
  // on the picked flit's tick and on the next one.
  function automatic void fault_step(int net, ppn_flit_t driven, output bit apply, output ppn_flit_t value);
    apply = 0;
    value = driven;
    if (noc_cycle >= fault_from[net] && noc_cycle < fault_until[net] && !fault_done[net]) begin
      if (!fault_one_flit[net]) begin
        apply = 1;
        value = fault_effect(fault_kind[net], driven, fault_prev[net]);
      end else if (fault_holding[net]) begin
        apply = 1;
        value = fault_prev[net];
        fault_done[net] = 1;
        if (driven.valid === 1'b1) fault_lost[net]++;
      end else if (fault_picks(fault_pick[net], driven)) begin
        apply = 1;
        value = fault_effect(fault_kind[net], driven, fault_prev[net]);
        fault_hit_edge[net] = noc_cycle;
        if (fault_kind[net] == FaultDelay) fault_holding[net] = 1;
        else fault_done[net] = 1;
      end
      if (apply && value != driven) fault_changed[net]++;
    end
    fault_prev[net] = driven;
  endfunction

  // A message fired on instant i is presented from tick i + 1, so while its tile sends, the value read back as the
  // NI's own carries a TT head on exactly those ticks. A forced value read back in its place fails here.
  function automatic void ni_driver_check(int tile, ppn_flit_t driven, bit sending);
    tb_timeline timeline = scoreboard.timeline;
    tb_image image;
    longint now;
    longint cycle;
    int mode;
    int tick;
    bit expected = 0;
    bit seen;

    if (!sending || timeline == null) return;
    now = scoreboard.now_of(noc_cycle) + NetTickLead;
    cycle = timeline.cycle_at(now);
    if (cycle < 0) return;
    image = timeline.image_of(cycle);
    mode = timeline.mode_of(cycle);
    tick = int'(now - timeline.cycle_start(cycle));
    foreach (image.msgs[mode][i]) if (image.msgs[mode][i].src == tile && image.msgs[mode][i].instant + 1 == tick) expected = 1;
    seen = driven.valid === 1'b1 && driven.cls == ClassTt && driven.head === 1'b1;
    ni_ticks_checked[tile]++;
    if (seen) ni_heads_seen[tile]++;
    if (seen != expected) begin
      ni_heads_bad[tile]++;
      if (ni_heads_bad[tile] <= 3)
        fail($sformatf("tile %0d: the NI's driven flit in cycle %0d tick %0d %s a head, the schedule %s one", tile,
                       cycle, tick, seen ? "is" : "is not", expected ? "fires" : "fires no"));
    end
  endfunction

  // the driver check must have run on every NI net the fault touched
  function automatic void ni_driver_summary(int res, int kind);
    int nets[$];
    if (eject_offset_known && eject_offset != scoreboard.now_offset - NetTickLead)
      fail($sformatf("the syncs put edge count less now at %0d, TIME_LO at %0d, a lead of %0d ticks expected",
                     eject_offset, scoreboard.now_offset, NetTickLead));
    res_nets(res, kind, nets);
    foreach (nets[i]) begin
      int tile = nets[i] - NiNetBase;
      if (tile < 0) continue;
      if (ni_heads_seen[tile] == 0)
        fail($sformatf("tile %0d: no head read back from the NI in %0d ticks under the fault", tile,
                       ni_ticks_checked[tile]));
      else
        note($sformatf(
             "tile %0d: %0d ticks and %0d heads read back from the NI under the fault, %0d off the schedule", tile,
             ni_ticks_checked[tile], ni_heads_seen[tile], ni_heads_bad[tile]));
    end
  endfunction

  // Arms a fault at a resource from a NoC edge on. The block's assertions watch these nets, so they stay off until
  // two cycles after fault_release.
  task automatic fault_inject(int kind, int res, longint from_edge, bit one_flit = 0, int pick = PickAny);
    int nets[$];
    res_nets(res, kind, nets);
    if (nets.size() == 0) begin
      fail($sformatf("fault at resource %0d: no such resource", res));
      return;
    end
    assertions_off();
    foreach (nets[i]) arm_net(nets[i], kind, from_edge, one_flit, pick);
  endtask

  // A tile's eject output is no resource of its own, so a fault there is armed on that one net.
  task automatic fault_inject_eject(int kind, int tile, longint from_edge, bit one_flit = 0, int pick = PickAny);
    assertions_off();
    arm_net(tile * NumPorts + PortLocal, kind, from_edge, one_flit, pick);
  endtask

  function automatic void arm_net(int net, int kind, longint from_edge, bit one_flit, int pick);
    fault_kind[net] = kind;
    fault_from[net] = from_edge;
    fault_until[net] = 64'h7FFF_FFFF_FFFF_FFFF;
    fault_one_flit[net] = one_flit;
    fault_pick[net] = pick;
    fault_holding[net] = 0;
    fault_done[net] = 0;
    fault_changed[net] = 0;
    fault_lost[net] = 0;
    fault_hit_edge[net] = -1;
    fault_prev[net] = FlitIdle;
    fault_armed[net] = 1;
    if (net >= NiNetBase) begin
      ni_ticks_checked[net-NiNetBase] = 0;
      ni_heads_seen[net-NiNetBase] = 0;
      ni_heads_bad[net-NiNetBase] = 0;
    end
  endfunction

  // the fault acts on no edge from this one on, so that its end can be given to the model
  function automatic void fault_end_at(longint until_edge);
    for (int net = 0; net < FaultNets; net++) if (fault_armed[net]) fault_until[net] = until_edge;
  endfunction

  task automatic fault_release();
    for (int net = 0; net < FaultNets; net++) fault_armed[net] = 0;
    @(negedge clk_noc);
    @(negedge clk_noc);
    for (int net = 0; net < FaultNets; net++)
      if (fault_forced[net]) fail($sformatf("fault net %0d still forced after its release", net));
    assertions_on();
  endtask

  // flits changed by the fault so far, over all nets of the resource
  function automatic int fault_flits_changed(int res, int kind);
    int nets[$];
    int total = 0;
    res_nets(res, kind, nets);
    foreach (nets[i]) total += fault_changed[nets[i]];
    return total;
  endfunction

  function automatic bit fault_transient_done(int res, int kind);
    int nets[$];
    res_nets(res, kind, nets);
    foreach (nets[i]) if (!fault_done[nets[i]]) return 0;
    return nets.size() != 0;
  endfunction

  task automatic fail_watch_start();
    fail_first_edge = -1;
    for (int t = 0; t < N; t++) fail_pulses[t] = 0;
    fail_watch = 1;
  endtask

  // A one-flit fault starts on a tick of its cycle. Failures and records are counted over the whole run.
  function automatic int model_fault(int kind, int res, int fault_cycle, int cycles, tb_image image,
                                     output model_fault_t result, input int tick = 0, input bit permanent = 1,
                                     input longint end_cycle = -1, input int end_tick = 0);
    int status;
    result.detect = -1;
    result.records = -1;
    result.local_cycle = -1;
    result.local_kind = EvalNone;
    result.named = -1;
    result.named_class = -1;
    result.group_count = 0;
    for (int i = 0; i < 3; i++) result.group[i] = -1;
    result.failures = 0;
    result.records_taken = 0;

    ppn_model_sim_clear();
    ppn_model_sim_epoch(last_epoch);
    for (int mode = 0; mode < NumModes; mode++)
      foreach (image.msgs[mode][i])
        if (tb_image::is_buffered(image.msgs[mode][i]))
          for (int k = 0; k < image.msgs[mode][i].words; k++)
            void'(ppn_model_sim_tx_word(image.msgs[mode][i].src, image.msgs[mode][i].port, k,
                                        tt_word(image.msgs[mode][i].src, image.msgs[mode][i].port, 0, k)));
    status = ppn_model_sim_diag_config(1, 1, 4, 2);
    if (status == 0) status = ppn_model_sim_fault(kind, res, fault_cycle, tick, permanent);
    if (status == 0 && end_cycle >= 0) status = ppn_model_sim_fault_end(int'(end_cycle), end_tick);
    if (status == 0) status = ppn_model_sim_run(fault_cycle + cycles);
    if (status != 0) return status;

    result.detect = ppn_model_sim_detect_cycle();
    for (int cycle = 1; cycle < fault_cycle + cycles; cycle++)
      for (int t = 0; t < N; t++)
        if (ppn_model_sim_report_taken(cycle, t) > 0 && ppn_model_sim_record_count(cycle - 1, t) > 0) begin
          if (result.records < 0) result.records = cycle;
          result.records_taken += ppn_model_sim_record_count(cycle - 1, t);
        end
    for (int cycle = 0; cycle < fault_cycle + cycles; cycle++)
      for (int t = 0; t < N; t++)
        for (int code = 1; code <= 4; code++) result.failures += ppn_model_sim_results(cycle, t, code);
    for (int cycle = fault_cycle; cycle < fault_cycle + cycles; cycle++) begin
      int kind_now = ppn_model_sim_eval(cycle, EvalKind);
      if (kind_now == EvalNamed) begin
        result.local_kind = EvalNamed;
        result.local_cycle = cycle;
        result.named = ppn_model_sim_eval(cycle, EvalId0);
        result.named_class = ppn_model_sim_eval(cycle, EvalClass);
        break;
      end else if (kind_now == EvalGroup) begin
        int count = ppn_model_sim_eval(cycle, EvalCount);
        bit same = result.local_kind == EvalGroup && result.group_count == count;
        for (int i = 0; i < 3; i++) if (i < count && ppn_model_sim_eval(cycle, EvalId0 + i) != result.group[i]) same = 0;
        if (!same) begin
          result.local_kind = EvalGroup;
          result.local_cycle = cycle;
          result.group_count = count;
          for (int i = 0; i < 3; i++) result.group[i] = (i < count) ? ppn_model_sim_eval(cycle, EvalId0 + i) : -1;
        end
      end
    end
    return 0;
  endfunction

  // a whole TT packet off the eject link: published if complete, unpoisoned, for this tile and with a good CRC
  function automatic void stamp_close(int tile, longint tail_now, logic [63:0] crc_word);
    ppn_head_t head = stamp_head[tile];
    ppn_head_t crc_head = head;
    stamp_pub_t pub;
    bit good;

    crc_head.route = '0;
    ppn_model_crc_reset();
    ppn_model_crc_word(crc_head);
    foreach (stamp_words[tile][i]) ppn_model_crc_word(stamp_words[tile][i]);
    good = !stamp_poisoned[tile] && stamp_words[tile].size() == int'(head.words) && head.dst == tile[3:0] &&
        crc_word == 64'(unsigned'(ppn_model_crc_final()));
    stamp_open[tile] = 0;
    if (head.kind != KindData || head.port >= MsgBufs) return;
    if (!good) begin
      stamp_dropped++;
      return;
    end
    pub.src = head.src;
    pub.seq = head.seq;
    pub.mode = head.mode;
    pub.tail = tail_now;
    pub.publish = tail_now + TailToPublish;
    stamp_pubs[tile][head.port].push_back(pub);
    if (stamp_pubs[tile][head.port].size() > StampKeep) void'(stamp_pubs[tile][head.port].pop_front());
    stamp_published++;
  endfunction

  function automatic void stamp_flit(int tile, ppn_flit_t flit, longint now);
    if (flit.head) begin
      stamp_open[tile] = 1;
      stamp_head[tile] = flit.data;
      stamp_words[tile].delete();
      stamp_poisoned[tile] = flit.poison;
      if (flit.tail) stamp_open[tile] = 0;
      return;
    end
    if (!stamp_open[tile]) return;
    if (flit.poison) stamp_poisoned[tile] = 1;
    if (flit.tail) stamp_close(tile, now, flit.data);
    else stamp_words[tile].push_back(flit.data);
  endfunction

  // One RX buffer read seen on the tile's AXI pins. The stamp must be the formula's tick and the monitored tail's
  // tick plus TailToPublish.
  function automatic void stamp_read(int tile, int port, logic [63:0] status, logic [63:0] arrival);
    tb_timeline timeline = scoreboard.timeline;
    longint stamp = longint'(arrival);
    longint cycle;
    longint start;
    tb_image image;
    int mode;
    int src = int'(status[23:20]);
    bit formula_found = 0;
    int best = -1;
    longint best_distance = -1;

    stamp_reads++;
    if (!status[0] || timeline == null) return;
    stamp_checked++;

    // the formula's tick
    cycle = timeline.cycle_at(stamp);
    if (cycle >= 0) begin
      start = timeline.cycle_start(cycle);
      image = timeline.image_of(cycle);
      mode  = timeline.mode_of(cycle);
      foreach (image.msgs[mode][i]) begin
        tb_msg_t msg = image.msgs[mode][i];
        if (tb_image::is_buffered(msg) && msg.dst == tile && msg.port == port && msg.src == src &&
            start + msg.instant + spec_latency(msg.routers, msg.words + 2) == stamp)
          formula_found = 1;
      end
    end
    if (!formula_found) begin
      stamp_mismatch++;
      fail($sformatf("rx %0d.%0d: stamp %0d from tile %0d is no formula tick E + c * cycle_len + L", tile, port, stamp,
                     src));
    end

    // the monitored tail
    foreach (stamp_pubs[tile][port][i]) begin
      stamp_pub_t pub = stamp_pubs[tile][port][i];
      longint distance = pub.publish + stamp_offset - stamp;
      if (distance < 0) distance = -distance;
      if (pub.src == src && (best < 0 || distance < best_distance)) begin
        best = i;
        best_distance = distance;
      end
    end
    if (best < 0) begin
      stamp_mismatch++;
      fail($sformatf("rx %0d.%0d: stamp %0d from tile %0d, but no tail from that tile was seen on the eject link",
                     tile, port, stamp, src));
    end else if (best_distance != 0) begin
      stamp_pub_t pub = stamp_pubs[tile][port][best];
      stamp_mismatch++;
      fail($sformatf(
           "rx %0d.%0d: stamp %0d from tile %0d, but the nearest tail left the router on %0d, so publication on %0d",
           tile, port, stamp, src, pub.tail + stamp_offset, pub.publish + stamp_offset));
    end else begin
      stamp_pub_t pub = stamp_pubs[tile][port][best];
      if (pub.seq != int'(status[15:8]) || pub.mode != int'(status[18:16]))
        fail($sformatf("rx %0d.%0d: status seq %0d mode %0d, the head on the eject link carried seq %0d mode %0d",
                       tile, port, status[15:8], status[18:16], pub.seq, pub.mode));
    end
  endfunction

  function automatic string stamp_summary();
    return $sformatf(
        "arrival stamps: %0d RX reads with a message checked against the formula and the eject links, %0d mismatches, %0d data messages followed to publication, %0d not published",
        stamp_checked, stamp_mismatch, stamp_published, stamp_dropped);
  endfunction
endclass

tb_fault_site fault_site = new();

// the same for the other tests of the testbench
function automatic string res_name(int res);
  return fault_site.res_name(res);
endfunction

function automatic string result_name(int code);
  return fault_site.result_name(code);
endfunction

function automatic string fault_kind_name(int kind);
  return fault_site.fault_kind_name(kind);
endfunction

function automatic int model_fault(int kind, int res, int fault_cycle, int cycles, tb_image image,
                                   output model_fault_t result, input int tick = 0, input bit permanent = 1,
                                   input longint end_cycle = -1, input int end_tick = 0);
  return fault_site.model_fault(kind, res, fault_cycle, cycles, image, result, tick, permanent, end_cycle, end_tick);
endfunction

// the edge count under which the nets carry a tick
function automatic longint edge_of_now(longint now);
  return now + scoreboard.now_offset - NetTickLead;
endfunction

task automatic fault_inject(int kind, int res, longint from_edge, bit one_flit = 0, int pick = PickAny);
  fault_site.fault_inject(kind, res, from_edge, one_flit, pick);
endtask

task automatic fault_release();
  fault_site.fault_release();
endtask

task automatic fault_inject_eject(int kind, int tile, longint from_edge, bit one_flit = 0, int pick = PickAny);
  fault_site.fault_inject_eject(kind, tile, from_edge, one_flit, pick);
endtask

initial
  for (int net = 0; net < FaultNets; net++) begin
    fault_armed[net]  = 0;
    fault_forced[net] = 0;
  end

for (genvar t = 0; t < N; t++) begin : gen_fault_net
  for (genvar p = 0; p < NumPorts; p++) begin : gen_router_port
    localparam int Net = t * NumPorts + p;

    always @(negedge clk_noc) begin
      if (fault_armed[Net] || fault_forced[Net]) begin
        ppn_flit_t driven;
        ppn_flit_t value;
        bit apply;
        if (fault_forced[Net]) release dut.router_out_flit[t][p];
        fault_forced[Net] = 1'b0;
        driven = dut.router_out_flit[t][p];
        if (fault_armed[Net]) begin
          fault_site.fault_step(Net, driven, apply, value);
          if (apply) begin
            fault_value[Net] = value;
            force dut.router_out_flit[t][p] = fault_value[Net];
            fault_forced[Net] = 1'b1;
          end
        end
      end
    end
  end

  // ni_flit is the NI's output register. A released variable keeps the forced value until its driver next assigns
  // it, so the force is lifted at the falling edge and the driven value is read just after the rising edge, once
  // the register has taken its own next value. The guardian still samples the forced value at the following edge.
  always @(negedge clk_noc)
    if (fault_forced[NiNetBase+t]) begin
      release dut.gen_tile[t].u_tile.ni_flit;
      fault_forced[NiNetBase+t] = 1'b0;
    end

  always @(posedge clk_noc)
    if (fault_armed[NiNetBase+t]) begin
      ppn_flit_t driven;
      ppn_flit_t value;
      bit apply;
      #1;
      if (fault_armed[NiNetBase+t] && !fault_forced[NiNetBase+t]) begin
        driven = dut.gen_tile[t].u_tile.ni_flit;
        fault_site.ni_driver_check(t, driven, dut.tile_stat[t].running === 1'b1 && dut.tile_stat[t].tt_stopped === 1'b0);
        fault_site.fault_step(NiNetBase + t, driven, apply, value);
        if (apply) begin
          fault_value[NiNetBase+t] = value;
          force dut.gen_tile[t].u_tile.ni_flit = fault_value[NiNetBase+t];
          fault_forced[NiNetBase+t] = 1'b1;
        end
      end
    end
end

for (genvar t = 0; t < N; t++) begin : gen_fail_watch
  always @(posedge clk_noc)
    if (fail_watch && dut.tile_stat[t].mon_fail === 1'b1) begin
      fail_pulses[t]++;
      if (fail_first_edge < 0) fail_first_edge = noc_cycle;
    end
end

// global time, which is zero once the NoC reset is released inside the block
always @(posedge clk_noc or negedge rst_noc_n)
  if (!rst_noc_n) stamp_now <= -ResetReleaseCycles;
  else stamp_now <= stamp_now + 1;

initial begin
  int value;
  stamp_on = 0;
  if ($value$plusargs("STAMP_CHECK=%d", value)) stamp_on = value != 0;
  // tb_top names the test at time zero, after this block may have run
  #1;
  if (test_name == "tt_latency" && !$test$plusargs("STAMP_CHECK=0")) stamp_on = 1;
  stamp_offset = 0;
  void'($value$plusargs("STAMP_OFFSET=%d", stamp_offset));
  stamp_published = 0;
  stamp_dropped = 0;
  stamp_reads = 0;
  stamp_checked = 0;
  stamp_mismatch = 0;
end

for (genvar t = 0; t < N; t++) begin : gen_stamp
  logic [15:0] read_addr[$];
  int read_beats[$];
  logic [63:0] beats[$];
  bit beats_ok;

  always @(posedge clk_noc)
    if (stamp_on && rst_noc_n === 1'b1) begin
      ppn_flit_t flit;
      flit = dut.router_out_flit[t][PortLocal];
      if (flit.valid === 1'b1 && flit.cls == ClassTt) fault_site.stamp_flit(t, flit, stamp_now);
    end

  always @(posedge aclk[t])
    if (!stamp_on || aresetn[t] !== 1'b1) begin
      read_addr.delete();
      read_beats.delete();
      beats.delete();
      beats_ok = 1;
    end else begin
      if (axi_req[t].ar_valid && axi_rsp[t].ar_ready) begin
        read_addr.push_back(axi_req[t].ar.addr);
        read_beats.push_back(int'(axi_req[t].ar.len) + 1);
      end
      if (axi_rsp[t].r_valid && axi_req[t].r_ready && read_addr.size() != 0) begin
        beats.push_back(axi_rsp[t].r_data);
        if (axi_rsp[t].r_resp != AxiRespOkay) beats_ok = 0;
        if (axi_rsp[t].r_last) begin
          logic [15:0] addr;
          int count;
          addr  = read_addr.pop_front();
          count = read_beats.pop_front();
          if (beats_ok && count == RxWords && beats.size() == RxWords && addr >= AxiRxBuf &&
              addr < AxiRxBuf + 16'(MsgBufs) * AxiRxStride && (addr - AxiRxBuf) % AxiRxStride == 0)
            fault_site.stamp_read(t, int'((addr - AxiRxBuf) / AxiRxStride), beats[8], beats[9]);
          beats.delete();
          beats_ok = 1;
        end
      end
    end
end

// The scoreboard checks every RX read it is handed, and the pin monitor must have seen at least as many.
initial begin
  #2;
  while (1) begin
    noc_cycles(10000);
    if (stamp_on && scoreboard.samples > stamp_reads + 2 * N)
      fail($sformatf("stamp monitor saw %0d RX reads on the pins, the scoreboard checked %0d", stamp_reads,
                     scoreboard.samples));
  end
end

final if (stamp_on) $display("NOTE %s: %s", test_name, fault_site.stamp_summary());

// diagnosis and recovery at the end of a cycle as the last ppn_model_sim_run gives them, in register form
typedef struct {
  logic [31:0]        named;
  logic [31:0]        group;
  logic [MaxRes-1:0]  fenced;
  logic [31:0]        log[$];
} model_diag_t;

function automatic void model_diag_at(int cycle, output model_diag_t expected);
  expected.named = '0;
  expected.group = '0;
  expected.fenced = '0;
  expected.log.delete();
  for (int c = 0; c <= cycle; c++) begin
    int kind = ppn_model_sim_eval(c, EvalKind);
    if (kind == EvalNamed) begin
      expected.named = '0;
      expected.named[31] = 1'b1;
      expected.named[10:8] = 3'(ppn_model_sim_eval(c, EvalClass));
      expected.named[6:0] = 7'(ppn_model_sim_eval(c, EvalId0));
    end else if (kind == EvalGroup) begin
      int count = ppn_model_sim_eval(c, EvalCount);
      expected.group = '0;
      expected.group[31] = 1'b1;
      expected.group[25:24] = 2'(count);
      for (int i = 0; i < count && i < 3; i++) expected.group[8*i+:7] = 7'(ppn_model_sim_eval(c, EvalId0 + i));
    end
  end
  for (int r = 0; r < NumResources; r++) expected.fenced[r] = ppn_model_sim_fenced(cycle, r) == 1;
  for (int i = 0; i < ppn_model_sim_log_count(); i++) begin
    logic [31:0] entry = '0;
    if (ppn_model_sim_log(i, LogCycle) > cycle) continue;
    entry[31] = 1'b1;
    entry[30:28] = 3'(ppn_model_sim_log(i, LogClass));
    entry[27:21] = 7'(ppn_model_sim_log(i, LogRes));
    entry[20:0] = 21'(ppn_model_sim_log(i, LogCycle));
    expected.log.push_back(entry);
  end
endfunction

function automatic string log_entries_text(logic [31:0] entries[$]);
  string text = "";
  foreach (entries[i])
    text = {text, $sformatf("%s%s %s cycle %0d", i ? "; " : "", result_name(int'(entries[i][30:28])),
                            res_name(int'(entries[i][27:21])), entries[i][20:0])};
  return text == "" ? "empty" : text;
endfunction

function automatic bit logs_equal(logic [31:0] a[$], logic [31:0] b[$]);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

// the differences between the registers and the model, empty when they agree
function automatic string model_diag_diff(model_diag_t expected, logic [31:0] named, logic [31:0] group,
                                          logic [MaxRes-1:0] fenced, logic [31:0] log[$]);
  string text = "";
  if (named != expected.named) text = {text, $sformatf(" DIAG_NAMED 0x%08h, model 0x%08h;", named, expected.named)};
  if (group != expected.group) text = {text, $sformatf(" DIAG_GROUP 0x%08h, model 0x%08h;", group, expected.group)};
  if (fenced != expected.fenced)
    text = {text, $sformatf(" FENCED 0x%020h, model 0x%020h;", fenced, expected.fenced)};
  if (!logs_equal(log, expected.log))
    text = {text, $sformatf(" FAULT_LOG %s, model %s;", log_entries_text(log), log_entries_text(expected.log))};
  return text;
endfunction
