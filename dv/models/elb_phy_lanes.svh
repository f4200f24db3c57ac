// elb_phy_lanes: the per-lane delay model of the PHY (doc/units/init.rst, "Training interface").
// Each byte lane l has a true write delay w[l], gate delay g[l], eye centre e[l] and half-eye
// h[l], in taps. The taps the controller drives act through a delay line of T_SETTLE core
// cycles (clock() once per core cycle): a tap changed in cycle c is used from cycle c + 4, the
// latest the contract allows, so a sweep that does not wait reads the previous tap's answer.
// Write leveling samples 1 when the write tap is at or above w; a read in gate-training mode
// keeps a lane's byte when the gate tap is at or above g and zeroes it otherwise; in eye-training
// mode it keeps the byte within h of e and complements it otherwise. Outside training, with
// tap_check on, a lane whose taps are off corrupts every byte it carries: a write through a
// write tap not within one of w stores the byte complemented, a read through a gate tap below g
// or an eye tap farther than h from e returns it XOR A5h.
class elb_phy_lanes;
  localparam int unsigned T_SETTLE = 4;
  localparam int unsigned MAX_TAP = (1 << elb_pkg::ELB_TAP_W) - 1;
  // Corruption outside training: writes complement a lane's bytes, reads XOR them with another
  // pattern, so that a lane off in both directions does not restore its data.
  localparam logic [7:0] READ_CORRUPT = 8'hA5;

  int unsigned nl;
  int w[elb_pkg::ELB_MAX_LANES];
  int g[elb_pkg::ELB_MAX_LANES];
  int e[elb_pkg::ELB_MAX_LANES];
  int h[elb_pkg::ELB_MAX_LANES];
  bit tap_check;
  // Tap delay lines: [k][l] is the tap of lane l k + 1 core cycles ago.
  int wl_line[T_SETTLE][elb_pkg::ELB_MAX_LANES];
  int gate_line[T_SETTLE][elb_pkg::ELB_MAX_LANES];
  int eye_line[T_SETTLE][elb_pkg::ELB_MAX_LANES];

  function new(int unsigned lanes);
    nl = lanes;
    tap_check = 1'b0;
    for (int unsigned l = 0; l < elb_pkg::ELB_MAX_LANES; l++) begin
      w[l] = 0;
      g[l] = 0;
      e[l] = 0;
      h[l] = MAX_TAP;
      for (int unsigned k = 0; k < T_SETTLE; k++) begin
        wl_line[k][l]   = 0;
        gate_line[k][l] = 0;
        eye_line[k][l]  = 0;
      end
    end
  endfunction

  function void set(int unsigned l, int wd, int gd, int ec, int he);
    if (l >= nl) return;
    w[l] = wd;
    g[l] = gd;
    e[l] = ec;
    h[l] = he;
  endfunction

  // Once per core cycle, after the cycle's data was evaluated: the taps driven in it.
  function void clock(int unsigned l, int wl_tap, int gate_tap, int eye_tap);
    for (int k = T_SETTLE - 1; k > 0; k--) begin
      wl_line[k][l]   = wl_line[k-1][l];
      gate_line[k][l] = gate_line[k-1][l];
      eye_line[k][l]  = eye_line[k-1][l];
    end
    wl_line[0][l]   = wl_tap;
    gate_line[0][l] = gate_tap;
    eye_line[0][l]  = eye_tap;
  endfunction

  // Taps in use now (driven T_SETTLE cycles ago).
  function int wl_tap(int unsigned l);
    return wl_line[T_SETTLE-1][l];
  endfunction

  function int gate_tap(int unsigned l);
    return gate_line[T_SETTLE-1][l];
  endfunction

  function int eye_tap(int unsigned l);
    return eye_line[T_SETTLE-1][l];
  endfunction

  function bit wl_sample(int unsigned l);
    return wl_tap(l) >= w[l];
  endfunction

  function bit gate_pass(int unsigned l);
    return gate_tap(l) >= g[l];
  endfunction

  function bit eye_pass(int unsigned l);
    int d;
    d = eye_tap(l) - e[l];
    if (d < 0) d = -d;
    return d <= h[l];
  endfunction

  function bit write_ok(int unsigned l);
    int d;
    d = wl_tap(l) - w[l];
    if (d < 0) d = -d;
    return d <= 1;
  endfunction

  // Lanes whose write tap corrupts a write burst now (bit per lane; 0 with tap_check off).
  function logic [elb_pkg::ELB_MAX_LANES-1:0] write_bad();
    logic [elb_pkg::ELB_MAX_LANES-1:0] m;
    m = '0;
    if (!tap_check) return m;
    for (int unsigned l = 0; l < nl; l++) m[l] = !write_ok(l);
    return m;
  endfunction

  // A read byte of lane l as the PHY returns it, with the lane's training modes.
  function logic [7:0] read_byte(int unsigned l, logic [7:0] d, bit gate_mode, bit eye_mode,
                                 ref bit corrupted);
    if (gate_mode) return gate_pass(l) ? d : 8'h00;
    if (eye_mode) return eye_pass(l) ? d : ~d;
    if (tap_check && !(gate_pass(l) && eye_pass(l))) begin
      corrupted = 1'b1;
      return d ^ READ_CORRUPT;
    end
    return d;
  endfunction

  function string sprint(int unsigned l);
    return $sformatf("lane %0d: W %0d, G %0d, E %0d, H %0d", l, w[l], g[l], e[l], h[l]);
  endfunction
endclass
