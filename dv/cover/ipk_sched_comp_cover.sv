// Status codes of the completion records, bound into ipk_sched_comp
module ipk_sched_comp_cover
  import ipk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input sched_job_t job_q,
    input logic       record_done_o,
    input logic       ring_error_o
);

  // Completion status
  status_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusOk);
  status_sig_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusSigInvalid);
  status_bad_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusBadDescriptor);
  status_curve_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusCurveInvalid);
  status_bounds :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusBounds);
  status_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusBusError);
  status_key_policy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusKeyPolicy);
  status_point_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusPointInvalid);
  status_scalar_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusScalarInvalid);
  status_entropy_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusEntropyFail);
  status_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusFault);
  status_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_done_o && job_q.status == StatusAborted);
  record_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_error_o);

endmodule

bind ipk_sched_comp ipk_sched_comp_cover u_comp_cover (.*);
