class tb_axi_txn;
  logic   [15:0] addr;
  int            beats;
  logic   [ 1:0] burst;
  logic   [63:0] data         [$];
  logic   [ 1:0] resp         [$];
  logic   [ 3:0] id;
  bit            lost;
  bit            accepted;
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

class tb_axi_master;
  virtual tb_axi_if vif;
  int               tile;
  semaphore         write_lock;
  semaphore         read_lock;
  int               ready_low_pct;
  int               valid_delay_max;
  int               timeout_cycles;

  function new(virtual tb_axi_if vif, int tile);
    this.vif = vif;
    this.tile = tile;
    write_lock = new(1);
    read_lock = new(1);
    ready_low_pct = 30;
    valid_delay_max = 3;
    timeout_cycles = 20000;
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

  // at least one falling edge first, because a caller can resume on another clock in the same time step
  task automatic random_delay(bit no_delay);
    if (!no_delay) tick(1 + rnd(valid_delay_max + 1));
  endtask

  // write address and data in parallel, then take the response
  task automatic write_burst(input logic [15:0] addr, input logic [63:0] words[$], input logic [1:0] burst,
                             output tb_axi_txn txn, input bit no_delay = 0);
    int waited;
    bit aw_done;
    bit w_done;

    txn = new();
    txn.addr = addr;
    txn.beats = words.size();
    txn.burst = burst;
    txn.id = 4'(rnd(16));
    write_lock.get();
    txn.start_cycle = noc_cycle;
    if (in_reset()) begin
      txn.lost = 1;
      write_lock.put();
      return;
    end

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
      write_lock.put();
      return;
    end

    // response with random backpressure
    waited = 0;
    forever begin
      vif.req.b_ready = (rnd(100) >= ready_low_pct);
      tick();
      waited++;
      if (vif.b_fire) break;
      if (in_reset()) begin
        txn.lost = 1;
        break;
      end
      if (waited >= timeout_cycles) begin
        fail($sformatf("%s write 0x%04h: no B in %0d cycles", name(), addr, timeout_cycles));
        txn.lost = 1;
        break;
      end
    end
    vif.req.b_ready = 1'b0;
    txn.end_cycle   = noc_cycle;
    if (!txn.lost) begin
      txn.resp.push_back(vif.rsp_seen.b_resp);
      if (vif.rsp_seen.b_id != txn.id)
        fail($sformatf("%s write 0x%04h: BID %0d for AWID %0d", name(), addr, vif.rsp_seen.b_id, txn.id));
      if (vif.rsp_seen.b_resp == 2'b01)
        fail($sformatf("%s write 0x%04h: EXOKAY without an exclusive access", name(), addr));
    end
    write_lock.put();
  endtask

  task automatic read_burst(input logic [15:0] addr, input int beats, output tb_axi_txn txn,
                            input logic [1:0] burst = AxiBurstIncr, input bit no_delay = 0);
    int waited;

    txn = new();
    txn.addr = addr;
    txn.beats = beats;
    txn.burst = burst;
    txn.id = 4'(rnd(16));
    read_lock.get();
    txn.start_cycle = noc_cycle;
    if (in_reset()) begin
      txn.lost = 1;
      read_lock.put();
      return;
    end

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
      read_lock.put();
      return;
    end
    txn.accepted = 1;

    // beats with random backpressure
    waited = 0;
    while (txn.data.size() < beats) begin
      vif.req.r_ready = (rnd(100) >= ready_low_pct);
      tick();
      waited++;
      if (in_reset()) begin
        txn.lost = 1;
        break;
      end
      if (vif.r_fire) begin
        txn.data.push_back(vif.rsp_seen.r_data);
        txn.resp.push_back(vif.rsp_seen.r_resp);
        if (vif.rsp_seen.r_id != txn.id)
          fail($sformatf("%s read 0x%04h: RID %0d for ARID %0d", name(), addr, vif.rsp_seen.r_id, txn.id));
        if (vif.rsp_seen.r_last != (txn.data.size() == beats))
          fail($sformatf(
               "%s read 0x%04h: RLAST %0b on beat %0d of %0d",
               name(),
               addr,
               vif.rsp_seen.r_last,
               txn.data.size() - 1,
               beats
               ));
        if (vif.rsp_seen.r_resp == 2'b01)
          fail($sformatf("%s read 0x%04h: EXOKAY without an exclusive access", name(), addr));
        waited = 0;
      end else if (waited >= timeout_cycles) begin
        fail($sformatf(
             "%s read 0x%04h: beat %0d missing after %0d cycles", name(), addr, txn.data.size(), timeout_cycles));
        txn.lost = 1;
        break;
      end
    end
    vif.req.r_ready = 1'b0;
    txn.end_cycle   = noc_cycle;
    read_lock.put();
  endtask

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
