// PHY MODEL FOR BOTH ENDS
// A retrain request from either end drops phy_ready at both ends for
// train_cycles cycles; a request during training restarts the count. Beats in
// the channel are lost when ready drops, and beats sent while it is low are
// dropped. A lane marked idle by the block reports not ready at once and ready
// again wake_cycles after the block clears idle. A lane drop makes the lane
// carry noise until the PHY notices it and retrains both ends.
class rgl_phy;
  virtual rgl_port_if vif[2];
  rgl_channel ch[2];  // ch[i] carries instance i to the other
  int train_cycles = 48;
  int wake_cycles = 24;
  int train_left;
  bit ready = 1;
  bit link_up[2];
  int lane_count[2][TB_LANES];
  bit [TB_LANES-1:0] lane_ready[2];
  int trainings;
  bit req_seen;
  longint drop_until[2][TB_LANES];
  longint retrain_at = -1;  // PHY's own retraining after a lane drop
  int own_trainings;
  int requested_trainings;
  bit flush_while_down;  // the channels lose every beat while a phy_link_up is low
  // cycles from a retrain request to the fall of phy_ready; requests in
  // between join the one waiting
  int retrain_lag = 0;
  longint lag_until = -1;

  // beat driven on phy_rx of each instance in the current cycle
  phy_vec_t rx_data[2];
  bit rx_valid[2];
  int rx_w[2];  // its framing as sent: lanes and beat index
  int rx_b[2];

  function new(virtual rgl_port_if va, virtual rgl_port_if vb);
    vif[0] = va;
    vif[1] = vb;
    ch[0] = new("channel A to B");
    ch[1] = new("channel B to A");
    link_up[0] = 1;
    link_up[1] = 1;
    lane_ready[0] = '1;
    lane_ready[1] = '1;
  endfunction

  function void retrain_now();
    train_left = train_cycles;
    ch[0].flush();
    ch[1].flush();
    // training repairs a dropped lane
    ch[0].drop_lane = -1;
    ch[1].drop_lane = -1;
    trainings++;
  endfunction

  // a lane of direction d carries noise and reports not ready at the receiver
  // until the given cycle
  function void lane_drop(int d, int lane, longint until_cycle);
    ch[d].lane_drop(lane, until_cycle);
    drop_until[1-d][lane] = until_cycle;
  endfunction

  // A lane of direction d fails: noise for detect cycles, then the PHY
  // retrains both ends. The lane is trained again with the others.
  function void lane_drop_retrain(int d, int lane, longint now, int detect);
    ch[d].lane_drop(lane, now + detect);
    retrain_at = now + detect;
  endfunction

  // link-up loss on one end, for later tests
  function void set_link_up(int i, bit up);
    link_up[i] = up;
  endfunction

  // values of cycle cyc
  function void sample (longint cyc);
    bit req;
    req = 0;
    for (int i = 0; i < 2; i++) begin
      if (vif[i].rst_n === 1'b1 && vif[i].phy_retrain === 1'b1) req = 1;
      ch[i].push(cyc, vif[i].phy_tx_data,
                 vif[i].rst_n === 1'b1 && vif[i].phy_tx_valid === 1'b1 && ready);
      for (int l = 0; l < TB_LANES; l++) begin
        if (vif[i].phy_lane_idle[l] === 1'b1) begin
          lane_count[i][l] = 0;
          lane_ready[i][l] = 0;
        end else if (drop_until[i][l] > cyc) begin
          lane_count[i][l] = 0;
          lane_ready[i][l] = 0;
        end else if (lane_count[i][l] < wake_cycles) lane_count[i][l]++;
        else lane_ready[i][l] = 1;
      end
    end
    if (flush_while_down && (vif[0].phy_link_up === 1'b0 || vif[1].phy_link_up === 1'b0)) begin
      ch[0].flush();
      ch[1].flush();
    end
    req_seen = req;
    if (req) requested_trainings++;
    if (retrain_at == cyc) begin
      own_trainings++;
      retrain_at = -1;
      req = 1;
    end
    if (req && retrain_lag > 0) begin
      if (lag_until < 0) lag_until = cyc + retrain_lag;
      req = 0;
    end
    if (lag_until == cyc) begin
      lag_until = -1;
      req = 1;
    end
    if (req) retrain_now();
  endfunction

  // drive cycle cyc
  function void drive(longint cyc);
    if (train_left > 0) begin
      ready = 0;
      train_left--;
    end else ready = 1;
    for (int i = 0; i < 2; i++) begin
      ch[1-i].pull(cyc, rx_data[i], rx_valid[i]);
      rx_w[i] = ch[1-i].rx_w;
      rx_b[i] = ch[1-i].rx_b;
      if (!ready) rx_valid[i] = 0;
      vif[i].phy_ready = ready;
      vif[i].phy_link_up = link_up[i];
      vif[i].phy_lane_ready = lane_ready[i];
      vif[i].phy_rx_valid = rx_valid[i];
      vif[i].phy_rx_data = rx_valid[i] ? rx_data[i] : '0;
    end
  endfunction
endclass
