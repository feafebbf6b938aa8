package ppn_diag_pkg;

  import ppn_pkg::*;

  // recovery uses the result types only
  /* verilator lint_off UNUSEDPARAM */
  // suspicion and per-cycle counts saturate at 255
  localparam int unsigned SuspW = 8;
  localparam int unsigned GroupMax = 3;

  // records decoded per tick, and resources updated per tick at an evaluation
  localparam int unsigned Lanes = 4;
  localparam int unsigned RecordGroups = ReportRecords / Lanes;
  localparam int unsigned WalkRows = MaxRes / Lanes;

  // ticks from the lane registers to the charge registers
  localparam int unsigned ChargeLatency = PathDecLatency + 1;

  // per-resource counters in equal slices of the resource ids
  localparam int unsigned CountSlices = 2;
  localparam int unsigned SliceRes = MaxRes / CountSlices;

  // taken reports waiting for their records to be counted
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueFreeW = $clog2(QueueDepth + 1);

  // evaluations under way at once: a bank switch can bring the next evaluation tick within a
  // tick of the last one; reports are tagged with the evaluation they belong to
  localparam int unsigned EvalDepth = 2;
  localparam int unsigned GenW = 2;

  // records taken in one tick, twelve per attachment
  localparam int unsigned RecordCountW = $clog2(2 * ReportRecords + 1);

  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic              valid;
    logic [2:0]        cls;
    logic [ResIdW-1:0] resource;
  } ppn_diag_name_t;

  // ids in rank order, ids[0] highest; unused ids are zero
  typedef struct packed {
    logic                            valid;
    logic [1:0]                      count;
    logic [GroupMax-1:0][ResIdW-1:0] ids;
  } ppn_diag_group_t;

  typedef struct packed {
    logic            valid;
    logic [CtxW-1:0] events;
  } ppn_diag_events_t;

  // a taken report as queued for counting, with the fence vector of its take tick
  typedef struct packed {
    logic [GenW-1:0]                 gen;
    logic [MaxRes-1:0]               fence;
    ppn_record_t [ReportRecords-1:0] records;
  } ppn_diag_entry_t;

  // resource ids that exist in the configured mesh
  function automatic logic [MaxRes-1:0] res_present(ppn_cfg_t cfg);
    logic [MaxRes-1:0] present;
    present = '0;
    for (int unsigned r = 0; r < MaxRes; r++) begin
      present[r] = r < num_tiles(cfg) || (r >= RouterResBase && r < RouterResBase + num_tiles(cfg))
          || (r >= LinkResBase && r < LinkResBase + num_links(cfg));
    end
    return present;
  endfunction

endpackage
