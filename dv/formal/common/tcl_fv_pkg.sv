// Checks shared by the formal wrappers
package tcl_fv_pkg;

  import tcl_pkg::*;

  // Every source's count has reached its barrier, compared modulo 2^32
  function automatic logic tcl_fv_barrier_met(input tcl_posted_count_t count,
                                              input tcl_posted_count_t barrier);
    logic [OrderSeqBits-1:0] distance;
    tcl_fv_barrier_met = 1'b1;
    for (int unsigned source = 0; source < OrderSources; source++) begin
      distance = count[source] - barrier[source];
      if (distance[OrderSeqBits-1]) tcl_fv_barrier_met = 1'b0;
    end
  endfunction

endpackage
