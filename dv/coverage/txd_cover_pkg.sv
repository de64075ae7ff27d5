// Cover point bookkeeping shared by the bound monitors

package txd_cover_pkg;

  import txd_pkg::*;

  // Threads of each flow parked on L1 misses, over every cluster
  int parked_threads[flow_id_t];

  function automatic void park(flow_id_t flow);
    if (parked_threads.exists(flow)) parked_threads[flow]++;
    else parked_threads[flow] = 1;
  endfunction

  function automatic void unpark(flow_id_t flow);
    if (!parked_threads.exists(flow)) return;
    parked_threads[flow]--;
    if (parked_threads[flow] <= 0) parked_threads.delete(flow);
  endfunction

  function automatic bit flow_parked(flow_id_t flow);
    return parked_threads.exists(flow);
  endfunction

  function automatic void clear_parked();
    parked_threads.delete();
  endfunction

endpackage
