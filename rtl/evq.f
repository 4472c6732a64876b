rtl/evq/el_evq.v
