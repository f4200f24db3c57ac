// elb_firewall_rec: one record of the firewall's violation log as software reads it (first or
// last denied granule access): valid, address of the access's first beat, port, AXI ID,
// direction, AxPROT and deciding region.
class elb_firewall_rec;
  bit valid;
  bit [63:0] addr;
  int unsigned port;
  bit [15:0] id;
  bit write;
  bit [2:0] prot;
  int unsigned region;

  function string sprint();
    if (!valid) return "(none)";
    return $sformatf(
        "%s p%0d id=%0h addr=%0h prot=%0d region %0d",
        str_if(
            write, "WR", "RD"
        ),
        port,
        id,
        addr,
        prot,
        region
    );
  endfunction
endclass
