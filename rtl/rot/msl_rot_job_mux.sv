// Merges fuse-loader and bus jobs onto the dispatcher's job port and returns each end by tag
module msl_rot_job_mux
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    msl_job_if.dispatch load_job,
    msl_job_if.dispatch bus_job,
    msl_job_if.qm       job
);

  logic load_first;
  logic to_loader;

  // JOBS
  assign load_first          = load_job.job_valid;
  assign job.job_valid       = load_job.job_valid || bus_job.job_valid;
  assign job.job_tag         = load_first ? load_job.job_tag : bus_job.job_tag;
  assign job.job_queue       = load_first ? load_job.job_queue : bus_job.job_queue;
  assign job.job_func        = load_first ? load_job.job_func : bus_job.job_func;
  assign job.job_desc        = load_first ? load_job.job_desc : bus_job.job_desc;
  assign load_job.job_ready  = job.job_ready && load_first;
  assign bus_job.job_ready   = job.job_ready && !load_first;

  // ENDS
  assign to_loader           = (job.end_tag == LOADER_TAG);
  assign load_job.end_valid  = job.end_valid && to_loader;
  assign bus_job.end_valid   = job.end_valid && !to_loader;
  assign load_job.end_tag    = job.end_tag;
  assign bus_job.end_tag     = job.end_tag;
  assign load_job.end_status = job.end_status;
  assign bus_job.end_status  = job.end_status;
  assign job.end_ready       = to_loader ? load_job.end_ready : bus_job.end_ready;

endmodule
