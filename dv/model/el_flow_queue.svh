// ============================================================================
// el_flow_queue.svh : expected egress frames of one flow
// ============================================================================

class el_flow_queue;
  el_frame frames[$];
endclass
