// elb_axi_txn: one AXI4 burst as the master sends it and as the slave answers it. Write data
// and strobes are held per beat on the full bus width (byte lane b of beat n is data[n][8b+:8]);
// the scoreboard fills in the responses and the time stamps (ps) of the handshakes.
class elb_axi_txn;
  static int unsigned next_uid = 0;
  int unsigned uid;
  int unsigned port;
  bit write;
  bit [7:0] id;
  bit [63:0] addr;
  bit [7:0] len;  // beats - 1
  bit [2:0] size;  // bytes per beat = 2**size
  bit [1:0] burst;  // 0 FIXED, 1 INCR, 2 WRAP
  bit lock;  // exclusive access
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  dv_data_t data[];  // write data per beat
  dv_strb_t strb[];  // write strobes per beat

  // Responses
  bit [1:0] bresp;
  bit [1:0] rresp[];
  dv_data_t rdata[];
  int unsigned rbeats;

  // Time stamps in ps: address presented, address handshake, first and last response handshake
  longint unsigned t_issue;
  longint unsigned t_addr;
  longint unsigned t_first;
  longint unsigned t_done;
  bit dropped;  // lost in a reset
  // The test declares that this write answers SLVERR on B (a fault it injected, such as a parity
  // error of its AXI async FIFO entry); the scoreboard then expects SLVERR and no write.
  bit exp_slverr;
  longint unsigned t_wbeat[$];  // W handshake of each beat sent so far
  // Firewall decision of every granule access of the burst in the split's order
  // (elb_ref_firewall), taken by the scoreboard at the address handshake: granule address,
  // address of the access's first beat, deciding region, allowed.
  bit [63:0] fw_gran[$];
  bit [63:0] fw_addr[$];
  int unsigned fw_beats[$];  // beats of each access
  int unsigned fw_region[$];
  bit fw_ok[$];
  string tag;  // traffic profile that made it (for statistics)

  function new();
    uid   = next_uid++;
    cache = 4'b0011;
    prot  = 3'b000;
    qos   = 4'd0;
    tag   = "";
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function int unsigned bytes_per_beat();
    return 1 << size;
  endfunction

  // Allocates the data and strobe arrays of a write (zero data, no strobes).
  function void alloc();
    data = new[beats()];
    strb = new[beats()];
    foreach (data[i]) begin
      data[i] = '0;
      strb[i] = '0;
    end
  endfunction

  // The firewall denies at least one granule of the burst.
  function bit fw_any_denied();
    foreach (fw_ok[i]) if (!fw_ok[i]) return 1;
    return 0;
  endfunction

  // The firewall denies the granule at granule address ga.
  function bit fw_denied(bit [63:0] ga);
    foreach (fw_gran[i]) if (fw_gran[i] == ga) return !fw_ok[i];
    return 0;
  endfunction

  // AxPROT[1]: 1 for a non-secure access.
  function bit nonsecure();
    return prot[1];
  endfunction

  function string burst_name();
    case (burst)
      2'd0: return "FIXED";
      2'd1: return "INCR";
      2'd2: return "WRAP";
      default: return "RSVD";
    endcase
  endfunction

  function string sprint();
    return $sformatf(
        "%s#%0d p%0d id=%0h addr=%0h len=%0d size=%0d %s%s qos=%0d prot=%0d",
        str_if(
            write, "WR", "RD"
        ),
        uid,
        port,
        id,
        addr,
        len,
        size,
        burst_name(),
        str_if(
            lock, " EXCL", ""
        ),
        qos,
        prot
    );
  endfunction
endclass
