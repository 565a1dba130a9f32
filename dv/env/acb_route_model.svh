class acb_route_model;
  int num_sockets;
  int shift;
  int intlv[ROUTE_INTLV];
  bit range_valid[ROUTE_RANGES];
  bit range_device[ROUTE_RANGES];
  int range_home[ROUTE_RANGES];
  longint range_base[ROUTE_RANGES];
  longint range_limit[ROUTE_RANGES];

  function new(int num_sockets);
    this.num_sockets = num_sockets;
    shift = 0;
    for (int i = 0; i < ROUTE_INTLV; i++) intlv[i] = i % num_sockets;
    for (int i = 0; i < ROUTE_RANGES; i++) range_valid[i] = 0;
  endfunction

  function void set_range(int index, longint base_page, longint limit_page, int home, bit device);
    range_valid[index] = 1;
    range_device[index] = device;
    range_home[index] = home;
    range_base[index] = base_page;
    range_limit[index] = limit_page;
  endfunction

  // returns the home socket, -1 for a routing error
  function int home_of(longint la, output bit device);
    longint page;
    page = la >> 6;
    device = 0;
    for (int i = 0; i < ROUTE_RANGES; i++) begin
      if (range_valid[i] && page >= range_base[i] && page <= range_limit[i]) begin
        device = range_device[i];
        if (range_home[i] >= num_sockets) return -1;
        return range_home[i];
      end
    end
    return intlv[(la >> shift) & 15];
  endfunction

  function int home(longint la);
    bit device;
    return home_of(la, device);
  endfunction

  function bit device(longint la);
    bit dev;
    void'(home_of(la, dev));
    return dev;
  endfunction
endclass
