rtl/tcp/el_tcp_class.v
rtl/tcp/el_tcp_hist.v
rtl/tcp/el_tcp_park.v
rtl/tcp/el_tcp_mark.v
rtl/tcp/el_tcp_ticket.v
rtl/tcp/el_tcp_out.v
rtl/tcp/el_tcp.v
