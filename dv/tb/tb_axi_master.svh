class tb_axi_txn;
  logic   [15:0] addr;
  int            beats;
  logic   [ 1:0] burst;
  logic   [63:0] data         [$];
  logic   [ 1:0] resp         [$];
  logic   [ 3:0] id;
  bit            lost;
  bit            accepted;
  bit            issued;
  bit            done;
  int            w_beats;
  longint        start_cycle;
  longint        accept_cycle;
  longint        end_cycle;

  function automatic logic [1:0] worst_resp();
    logic [1:0] worst = AxiRespOkay;
    foreach (resp[i]) if (resp[i] > worst) worst = resp[i];
    return worst;
  endfunction
endclass

// The agent issues AW, W and AR in call order and takes B and R for every transaction still open. With
// outstanding at 1 a transaction holds the port from its call to its last response.
class tb_axi_master;
  localparam int MaxOutstanding = 8;

  virtual tb_axi_if vif;
  int               tile;
  semaphore         write_lock;
  semaphore         read_lock;
  semaphore         write_issue;
  semaphore         read_issue;
  int               outstanding;
  int               ready_low_pct;
  int               valid_delay_max;
  int               timeout_cycles;

  tb_axi_txn        writes_open    [$];
  tb_axi_txn        reads_open     [$];
  realtime          serviced_at;
  int               writes_peak;
  int               reads_peak;
  int               wrap_bursts;
  int               fixed_bursts;

  function new(virtual tb_axi_if vif, int tile);
    this.vif = vif;
    this.tile = tile;
    write_lock = new(MaxOutstanding);
    read_lock = new(MaxOutstanding);
    write_issue = new(1);
    read_issue = new(1);
    outstanding = 1;
    ready_low_pct = 30;
    valid_delay_max = 3;
    timeout_cycles = 20000;
    serviced_at = -1;
    writes_peak = 0;
    reads_peak = 0;
    wrap_bursts = 0;
    fixed_bursts = 0;
  endfunction

  function automatic string name();
    return $sformatf("axi%0d", tile);
  endfunction

  task automatic reset_outputs();
    vif.req = '0;
  endtask

  task automatic tick(int cycles = 1);
    repeat (cycles) @(negedge vif.aclk);
  endtask

  function automatic bit in_reset();
    return vif.aresetn !== 1'b1;
  endfunction

  function automatic int lock_keys();
    return (outstanding <= 1) ? MaxOutstanding : 1;
  endfunction

  // at least one falling edge first, because a caller can resume on another clock in the same time step
  task automatic random_delay(bit no_delay);
    if (!no_delay) tick(1 + rnd(valid_delay_max + 1));
  endtask

  function automatic bit writes_waiting();
    foreach (writes_open[i]) if (writes_open[i].issued) return 1;
    return 0;
  endfunction

  function automatic bit reads_waiting();
    foreach (reads_open[i]) if (reads_open[i].accepted) return 1;
    return 0;
  endfunction

  function automatic void drive_ready();
    vif.req.b_ready = writes_waiting() && rnd(100) >= ready_low_pct;
    vif.req.r_ready = reads_waiting() && rnd(100) >= ready_low_pct;
  endfunction

  function automatic void drop_open(ref tb_axi_txn open[$], input tb_axi_txn txn);
    foreach (open[i])
      if (open[i] == txn) begin
        open.delete(i);
        return;
      end
  endfunction

  function automatic void count_peaks();
    int writes = 0;
    int reads = 0;
    foreach (writes_open[i]) if (writes_open[i].accepted) writes++;
    foreach (reads_open[i]) if (reads_open[i].accepted) reads++;
    if (writes > writes_peak) writes_peak = writes;
    if (reads > reads_peak) reads_peak = reads;
  endfunction

  function automatic void count_burst(logic [1:0] burst);
    if (burst == AxiBurstWrap) wrap_bursts++;
    if (burst == AxiBurstFixed) fixed_bursts++;
  endfunction

  // every open transaction ends as lost, as in a tile reset; a test calls this itself after a reset pulse
  // shorter than the tile clock's low phase, which no falling edge sees
  function automatic void lose_open();
    foreach (writes_open[i]) begin
      writes_open[i].lost = 1;
      writes_open[i].done = 1;
    end
    foreach (reads_open[i]) begin
      reads_open[i].lost = 1;
      reads_open[i].done = 1;
    end
    writes_open.delete();
    reads_open.delete();
    vif.req.b_ready = 1'b0;
    vif.req.r_ready = 1'b0;
  endfunction

  // B and R of the last rising edge, taken once per falling edge by whichever waiter wakes first
  function automatic void service();
    if (serviced_at == $realtime) return;
    serviced_at = $realtime;

    if (in_reset()) begin
      lose_open();
      return;
    end

    if (vif.b_fire) begin
      int index = -1;
      foreach (writes_open[i]) if (index < 0 && writes_open[i].issued && writes_open[i].id == vif.rsp_seen.b_id) index = i;
      if (index < 0) fail($sformatf("%s: B with BID %0d, but no such write is open", name(), vif.rsp_seen.b_id));
      else begin
        tb_axi_txn txn = writes_open[index];
        txn.resp.push_back(vif.rsp_seen.b_resp);
        if (vif.rsp_seen.b_resp == 2'b01)
          fail($sformatf("%s write 0x%04h: EXOKAY without an exclusive access", name(), txn.addr));
        txn.end_cycle = noc_cycle;
        txn.done = 1;
        writes_open.delete(index);
      end
    end

    if (vif.r_fire) begin
      int index = -1;
      foreach (reads_open[i]) if (index < 0 && reads_open[i].accepted && reads_open[i].id == vif.rsp_seen.r_id) index = i;
      if (index < 0) fail($sformatf("%s: R beat with RID %0d, but no such read is open", name(), vif.rsp_seen.r_id));
      else begin
        tb_axi_txn txn = reads_open[index];
        txn.data.push_back(vif.rsp_seen.r_data);
        txn.resp.push_back(vif.rsp_seen.r_resp);
        if (vif.rsp_seen.r_last != (txn.data.size() == txn.beats))
          fail($sformatf(
               "%s read 0x%04h: RLAST %0b on beat %0d of %0d", name(), txn.addr, vif.rsp_seen.r_last,
               txn.data.size() - 1, txn.beats));
        if (vif.rsp_seen.r_resp == 2'b01)
          fail($sformatf("%s read 0x%04h: EXOKAY without an exclusive access", name(), txn.addr));
        if (vif.rsp_seen.r_last || txn.data.size() == txn.beats) begin
          txn.end_cycle = noc_cycle;
          txn.done = 1;
          reads_open.delete(index);
        end
      end
    end

    drive_ready();
  endfunction

  // waits for the last response of a transaction; a stall longer than timeout_cycles fails it
  task automatic await(tb_axi_txn txn, string what);
    int waited = 0;
    int beats = txn.data.size();
    drive_ready();
    while (!txn.done) begin
      tick();
      service();
      if (txn.done) break;
      if (txn.data.size() != beats) begin
        beats  = txn.data.size();
        waited = 0;
      end else if (++waited >= timeout_cycles) begin
        if (what == "write") fail($sformatf("%s write 0x%04h: no B in %0d cycles", name(), txn.addr, timeout_cycles));
        else
          fail($sformatf(
               "%s read 0x%04h: beat %0d missing after %0d cycles", name(), txn.addr, txn.data.size(), timeout_cycles));
        txn.lost = 1;
        txn.done = 1;
        if (what == "write") drop_open(writes_open, txn);
        else drop_open(reads_open, txn);
      end
    end
    if (txn.end_cycle == 0) txn.end_cycle = noc_cycle;
  endtask

  // write address and data in parallel, then take the response
  task automatic write_burst(input logic [15:0] addr, input logic [63:0] words[$], input logic [1:0] burst,
                             output tb_axi_txn txn, input bit no_delay = 0);
    int keys = lock_keys();
    int waited;
    bit aw_done;
    bit w_done;

    txn = new();
    txn.addr = addr;
    txn.beats = words.size();
    txn.burst = burst;
    txn.id = 4'(rnd(16));
    write_lock.get(keys);
    txn.start_cycle = noc_cycle;
    if (in_reset()) begin
      txn.lost = 1;
      write_lock.put(keys);
      return;
    end

    write_issue.get();
    if (in_reset()) begin
      txn.lost = 1;
      write_issue.put();
      write_lock.put(keys);
      return;
    end
    writes_open.push_back(txn);
    fork
      begin : address_phase
        random_delay(no_delay);
        vif.req.aw.id = txn.id;
        vif.req.aw.addr = addr;
        vif.req.aw.len = 8'(words.size() - 1);
        vif.req.aw.size = 3'd3;
        vif.req.aw.burst = burst;
        vif.req.aw_valid = 1'b1;
        waited = 0;
        do begin
          tick();
          waited++;
        end while (!vif.aw_fire && !in_reset() && waited < timeout_cycles);
        vif.req.aw_valid = 1'b0;
        aw_done = vif.aw_fire;
        txn.accept_cycle = noc_cycle;
        if (aw_done) begin
          txn.accepted = 1;
          count_peaks();
          count_burst(burst);
        end
      end
      begin : data_phase
        int beat_waited;
        w_done = 1;
        foreach (words[i]) begin
          if (in_reset()) begin
            w_done = 0;
            break;
          end
          random_delay(no_delay);
          vif.req.w_data = words[i];
          vif.req.w_strb = '1;
          vif.req.w_last = (i == words.size() - 1);
          vif.req.w_valid = 1'b1;
          beat_waited = 0;
          do begin
            tick();
            beat_waited++;
          end while (!vif.w_fire && !in_reset() && beat_waited < timeout_cycles);
          vif.req.w_valid = 1'b0;
          if (!vif.w_fire) begin
            w_done = 0;
            break;
          end
          txn.w_beats++;
        end
      end
    join

    if (!aw_done || !w_done) begin
      if (!in_reset())
        fail($sformatf("%s write 0x%04h: AW or W not accepted in %0d cycles", name(), addr, timeout_cycles));
      txn.lost = 1;
      drop_open(writes_open, txn);
      write_issue.put();
      write_lock.put(keys);
      return;
    end
    txn.issued = 1;
    write_issue.put();

    await(txn, "write");
    write_lock.put(keys);
  endtask

  task automatic read_burst(input logic [15:0] addr, input int beats, output tb_axi_txn txn,
                            input logic [1:0] burst = AxiBurstIncr, input bit no_delay = 0);
    int keys = lock_keys();
    int waited;

    txn = new();
    txn.addr = addr;
    txn.beats = beats;
    txn.burst = burst;
    txn.id = 4'(rnd(16));
    read_lock.get(keys);
    txn.start_cycle = noc_cycle;
    if (in_reset()) begin
      txn.lost = 1;
      read_lock.put(keys);
      return;
    end

    read_issue.get();
    if (in_reset()) begin
      txn.lost = 1;
      read_issue.put();
      read_lock.put(keys);
      return;
    end
    reads_open.push_back(txn);
    random_delay(no_delay);
    vif.req.ar.id = txn.id;
    vif.req.ar.addr = addr;
    vif.req.ar.len = 8'(beats - 1);
    vif.req.ar.size = 3'd3;
    vif.req.ar.burst = burst;
    vif.req.ar_valid = 1'b1;
    waited = 0;
    do begin
      tick();
      waited++;
    end while (!vif.ar_fire && !in_reset() && waited < timeout_cycles);
    vif.req.ar_valid = 1'b0;
    txn.accept_cycle = noc_cycle;
    if (!vif.ar_fire) begin
      if (!in_reset()) fail($sformatf("%s read 0x%04h: AR not accepted in %0d cycles", name(), addr, timeout_cycles));
      txn.lost = 1;
      drop_open(reads_open, txn);
      read_issue.put();
      read_lock.put(keys);
      return;
    end
    txn.accepted = 1;
    count_peaks();
    count_burst(burst);
    read_issue.put();

    await(txn, "read");
    read_lock.put(keys);
  endtask

  // no transaction of this port is open or waiting
  function automatic bit idle();
    return writes_open.size() == 0 && reads_open.size() == 0;
  endfunction

  // single-beat helpers for tile registers
  task automatic write_word(input logic [15:0] addr, input logic [63:0] value, output logic [1:0] resp);
    tb_axi_txn txn;
    logic [63:0] words[$];
    words.push_back(value);
    write_burst(addr, words, AxiBurstIncr, txn);
    resp = txn.lost ? 2'bxx : txn.resp[0];
  endtask

  task automatic read_word(input logic [15:0] addr, output logic [63:0] value, output logic [1:0] resp);
    tb_axi_txn txn;
    read_burst(addr, 1, txn);
    value = txn.lost ? 'x : txn.data[0];
    resp  = txn.lost ? 2'bxx : txn.resp[0];
  endtask
endclass
