// Hazard record of the tag pipeline ops in T2-T4, from the CAM answers and the later releases.
module slc_tagpipe_hazard
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // Releases of MSHRs and write-back entries
  input  logic [MSHRS-1:0]   mshr_freed_i,
  input  logic [WBS-1:0]     wb_freed_i,

  // CAM answers for the op in T2
  input  mshr_cam_t          mshr_cam_i,
  input  wb_cam_t            wb_cam_i,
  input  logic [REPLAYS-1:0] parked_i,       // replay queue
  input  logic               t2_request_i,   // the op in T2 is a request
  input  logic               t2_maint_i,     // the op in T2 is a maintenance step

  // Stage moves
  input  logic               t1_move_i,
  input  logic               t2_move_i,
  input  logic               t3_move_i,

  // Records
  output hazard_t            t3_o,
  output hazard_t            t4_o            // with the releases of this cycle
);

  // Releases, widened so that any index can select them
  logic [(1 << MSHR_W)-1:0] mshr_freed_ext;
  logic [(1 << WB_W)-1:0]   wb_freed_ext;

  assign mshr_freed_ext = {{((1 << MSHR_W) - MSHRS){1'b0}}, mshr_freed_i};
  assign wb_freed_ext   = {{((1 << WB_W) - WBS){1'b0}}, wb_freed_i};

  function automatic hazard_t track(hazard_t hazard);
    hazard_t result;
    result = hazard;
    if (mshr_freed_ext[hazard.mshr_index]) result.mshr_hit = 1'b0;
    if (hazard.wb_hit && wb_freed_ext[hazard.wb_index]) result.wb_freed = 1'b1;
    return result;
  endfunction

  // T2 HAZARD LOOKUP
  // The MSHR and write-back CAMs take the line of the op in T1 and register their answer,
  // which arrives in the op's first T2 cycle and is kept here while the op stays in T2. An
  // answer leaves out the releases of its lookup cycle and the commit on commit_o in that
  // cycle. Releases from the op's first T2 cycle on are tracked here, and an op of a set being
  // decided is held at T0, so no op can see stale state. The replay queue's CAM answers for
  // the op in T2 in every cycle.
  logic    t2_first_q;  // the CAMs answer for the op in T2
  hazard_t t2_cam;
  hazard_t t2_cam_q;
  hazard_t t2_hazard;
  hazard_t t3_hazard_q;
  hazard_t t4_hazard_q;

  always_comb begin
    t2_cam = '0;
    if (t2_request_i) begin
      t2_cam.mshr_hit          = mshr_cam_i.hit;
      t2_cam.mshr_index        = mshr_cam_i.index;
      t2_cam.mshr_has_reads    = mshr_cam_i.has_reads;
      t2_cam.mshr_targets_full = mshr_cam_i.targets_full;
      t2_cam.mshr_noalloc      = mshr_cam_i.noalloc;
      t2_cam.fill_pending      = mshr_cam_i.fill_pending;
      t2_cam.wb_hit            = wb_cam_i.hit;
      t2_cam.wb_index          = wb_cam_i.index;
      t2_cam.wb_full_line      = wb_cam_i.full_line;
    end
    if (t2_maint_i) t2_cam.fill_pending = mshr_cam_i.fill_pending;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_first_q <= 1'b0;
    end else begin
      t2_first_q <= t1_move_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t2_cam_q <= track(t2_first_q ? t2_cam : t2_cam_q);
  end

  always_comb begin
    t2_hazard = t2_first_q ? t2_cam : t2_cam_q;
    if (t2_request_i) t2_hazard.parked = parked_i;
  end

  // T3 AND T4
  always_ff @(posedge clk_i) begin
    if (t2_move_i) begin
      t3_hazard_q <= track(t2_hazard);
    end else begin
      t3_hazard_q <= track(t3_hazard_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (t3_move_i) begin
      t4_hazard_q <= track(t3_hazard_q);
    end else begin
      t4_hazard_q <= track(t4_hazard_q);
    end
  end

  assign t3_o = t3_hazard_q;
  assign t4_o = track(t4_hazard_q);

endmodule
