class tb_apb_master;
  virtual tb_apb_if vif;
  semaphore         lock;
  int               timeout_cycles;
  int               writes;
  bit               trace;
  bit               immediate;
  bit               read_noise;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
    lock = new(1);
    timeout_cycles = 20000;
    trace = $test$plusargs("APB_TRACE");
  endfunction

  task automatic reset_outputs();
    vif.req = '0;
  endtask

  // PWDATA has no meaning in a read, so with read_noise set a read drives a new value on it in every cycle
  function automatic logic [31:0] noise_word();
    logic [31:0] word;
    do word = {16'(rnd(65536)), 16'(rnd(65536))}; while (word == vif.req.pwdata);
    return word;
  endfunction

  // setup phase starts on the call, which must come at a falling edge
  task automatic transfer(input logic [31:0] addr, input bit write, input logic [31:0] wdata, output logic [31:0] rdata,
                          output bit err);
    int waited = 0;

    // a caller may resume on another clock in the same time step as this falling edge, so it waits for the
    // next one unless it has just seen this one itself
    lock.get();
    if (!immediate) @(negedge vif.pclk);
    immediate = 0;
    if (trace) $display("APB %0d start %s 0x%08h", noc_cycle, write ? "write" : "read", addr);
    vif.req.paddr = addr;
    vif.req.pwrite = write;
    vif.req.pwdata = (read_noise && !write) ? noise_word() : wdata;
    vif.req.pstrb = write ? 4'hF : 4'h0;
    vif.req.pprot = 3'b000;
    vif.req.psel = 1'b1;
    vif.req.penable = 1'b0;
    @(negedge vif.pclk);
    vif.req.penable = 1'b1;
    if (read_noise && !write) vif.req.pwdata = noise_word();
    do begin
      @(negedge vif.pclk);
      waited++;
      if (read_noise && !write) vif.req.pwdata = noise_word();
    end while (!vif.done && waited < timeout_cycles);
    vif.req.psel = 1'b0;
    vif.req.penable = 1'b0;
    if (!vif.done) begin
      fail($sformatf("apb %s 0x%08h: PREADY low for %0d cycles", write ? "write" : "read", addr, timeout_cycles));
      rdata = 'x;
      err   = 1;
    end else begin
      rdata = vif.rsp_seen.prdata;
      err   = vif.rsp_seen.pslverr;
    end
    if (write) writes++;
    if (trace)
      $display(
          "APB %0d %s 0x%08h %s 0x%08h%s",
          noc_cycle,
          write ? "write" : "read ",
          addr,
          write ? "=" : "->",
          write ? wdata : rdata,
          err ? " PSLVERR" : ""
      );
    lock.put();
  endtask

  task automatic apb_write(input logic [31:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, unused, err);
  endtask

  task automatic apb_read(input logic [31:0] addr, output logic [31:0] data, output bit err);
    transfer(addr, 1'b0, '0, data, err);
  endtask

  // a write that must be accepted
  task automatic write_ok(input logic [31:0] addr, input logic [31:0] data);
    bit err;
    apb_write(addr, data, err);
    if (err) fail($sformatf("apb write 0x%08h = 0x%08h: PSLVERR", addr, data));
  endtask

  task automatic read_ok(input logic [31:0] addr, output logic [31:0] data);
    bit err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("apb read 0x%08h: PSLVERR", addr));
  endtask

  task automatic write_refused(input logic [31:0] addr, input logic [31:0] data, input string what);
    bit err;
    apb_write(addr, data, err);
    if (!err) fail($sformatf("%s: apb write 0x%08h = 0x%08h accepted, PSLVERR expected", what, addr, data));
  endtask

  // the firmware's image load into bank SCHED_BANK_SEL
  task automatic load_image(input string path, output tb_image image);
    logic [31:0] bank;
    int status;

    image  = null;
    status = ppn_model_load(path);
    if (status != 0) begin
      fail($sformatf("load_image %s: model refused it (%0d: %s)", path, status, ppn_model_error()));
      return;
    end
    image = new(path);
    read_ok(RegSchedBankSel, bank);
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int entry = 0; entry < ppn_model_entry_count(tile); entry++)
      for (int word = 0; word < 3; word++)
      write_ok(entry_reg(tile, entry, word), ppn_model_entry_word(tile, entry, word));
      for (int index = 0; index < ppn_model_window_count(tile); index++)
      write_ok(window_reg(tile, index), ppn_model_window(tile, index));
      for (int mode = 0; mode < NumModes; mode++)
      write_ok(guard_root_reg(tile, mode), ppn_model_guard_root(tile, mode));
      for (int dst = 0; dst < NumTiles; dst++) write_ok(be_route_reg(tile, dst), ppn_model_be_route(tile, dst));
    end
    write_ok(bank[0] ? RegCycleLen1 : RegCycleLen0, image.cycle_len);
    if (ppn_model_eval_tick() >= 0) write_ok(bank[0] ? RegEvalTick1Load : RegEvalTick0Load, ppn_model_eval_tick());
  endtask

  task automatic poll(input logic [31:0] addr, input logic [31:0] mask, input logic [31:0] value, input int timeout,
                      output bit ok);
    logic [31:0] data;
    bit err;
    longint deadline = noc_cycle + timeout;

    ok = 0;
    while (noc_cycle < deadline) begin
      apb_read(addr, data, err);
      if (!err && (data & mask) == value) begin
        ok = 1;
        return;
      end
      repeat (8) @(negedge vif.pclk);
    end
  endtask
endclass
