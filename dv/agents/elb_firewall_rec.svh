// elb_firewall_rec: one record of the firewall's violation log as software reads it (first or
// last denied access): valid, address, port, AXI ID, direction and deciding region.
class elb_firewall_rec;
  bit valid;
  bit [63:0] addr;
  int unsigned port;
  bit [7:0] id;
  bit write;
  int unsigned region;

  function string sprint();
    if (!valid) return "(none)";
    return $sformatf(
        "%s p%0d id=%0h addr=%0h region %0d", str_if(write, "WR", "RD"), port, id, addr, region
    );
  endfunction
endclass
