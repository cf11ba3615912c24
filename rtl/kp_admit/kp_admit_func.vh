// The including module takes its widths from kp_admit_params.vh.

// Whether a release of k cells reaches past the headroom count, and past
// the headroom and shared counts together. A release is at most 256
// cells, so only the low bits of the counts are added.
function past_headroom;
  input [CNT_W-1:0] hu;
  input [K_W-1:0] k;
  begin
    past_headroom = !(|hu[CNT_W-1:K_W]) && (hu[K_W-1:0] < k);
  end
endfunction

function past_shared;
  input [CNT_W-1:0] su;
  input [CNT_W-1:0] hu;
  input [K_W-1:0] k;
  reg [K_W:0] hs_low;
  begin
    hs_low = {1'b0, hu[K_W-1:0]} + {1'b0, su[K_W-1:0]};
    past_shared = !(|hu[CNT_W-1:K_W]) && !(|su[CNT_W-1:K_W]) && (hs_low < {1'b0, k});
  end
endfunction

// A release of k cells taken from headroom, then shared, then floor.
// Returns the three released counts and the cells taken from headroom and
// from the shared pool. Both sums of the counts and k are formed side by
// side, so only one carry chain precedes the selects.
function [REL_W-1:0] release_split;
  input [CNT_W-1:0] fu;
  input [CNT_W-1:0] su;
  input [CNT_W-1:0] hu;
  input [K_W-1:0] k;
  reg [CNT_W-1:0] h_left;
  reg [CNT_W-1:0] hs_left;
  reg h_short;
  reg hs_short;
  reg [K_W-1:0] s_need;
  reg [CNT_W-1:0] fu_rel;
  reg [CNT_W-1:0] su_rel;
  reg [CNT_W-1:0] hu_rel;
  reg [K_W-1:0] take_h;
  reg [K_W-1:0] take_s;
  begin
    h_left = hu - {{(CNT_W - K_W) {1'b0}}, k};
    hs_left = hu + su - {{(CNT_W - K_W) {1'b0}}, k};
    h_short = past_headroom(hu, k);
    hs_short = past_shared(su, hu, k);
    s_need = k - hu[K_W-1:0];
    hu_rel = h_short ? {CNT_W{1'b0}} : h_left;
    su_rel = !h_short ? su : hs_short ? {CNT_W{1'b0}} : hs_left;
    fu_rel = !hs_short ? fu : fu + hu + su - {{(CNT_W - K_W) {1'b0}}, k};
    take_h = h_short ? hu[K_W-1:0] : k;
    take_s = !h_short ? {K_W{1'b0}} : hs_short ? su[K_W-1:0] : s_need;
    release_split = {hs_short, h_short, take_s, take_h, hu_rel, su_rel, fu_rel};
  end
endfunction

// The floor count of a queue less its floor, after a release of k cells and
// an added count add_n - sub_r, as a signed OVR_W-bit value. The released
// floor count is fu, or fu + hu + su - k when the release reaches the floor,
// and each candidate is one carry chain.
function [OVR_W-1:0] floor_diff;
  input [CNT_W-1:0] fu;
  input [CNT_W-1:0] su;
  input [CNT_W-1:0] hu;
  input [K_W-1:0] k;
  input [N_W-1:0] add_n;
  input [N_W-1:0] sub_r;
  input [CNT_W-1:0] floor;
  reg [OVR_W-1:0] fu_w;
  reg [OVR_W-1:0] su_w;
  reg [OVR_W-1:0] hu_w;
  reg [OVR_W-1:0] k_w;
  reg [OVR_W-1:0] add_w;
  reg [OVR_W-1:0] sub_w;
  reg [OVR_W-1:0] floor_w;
  reg [OVR_W-1:0] diff_keep;
  reg [OVR_W-1:0] diff_dig;
  begin
    fu_w = {{(OVR_W - CNT_W) {1'b0}}, fu};
    su_w = {{(OVR_W - CNT_W) {1'b0}}, su};
    hu_w = {{(OVR_W - CNT_W) {1'b0}}, hu};
    k_w = {{(OVR_W - K_W) {1'b0}}, k};
    add_w = {{(OVR_W - N_W) {1'b0}}, add_n};
    sub_w = {{(OVR_W - N_W) {1'b0}}, sub_r};
    floor_w = {{(OVR_W - CNT_W) {1'b0}}, floor};
    diff_keep = fu_w + add_w - floor_w - sub_w;
    diff_dig = fu_w + hu_w + su_w + add_w - floor_w - k_w - sub_w;
    floor_diff = past_shared(su, hu, k) ? diff_dig : diff_keep;
  end
endfunction

// Shared part r of a charge of n cells, from the floor difference d:
// n when the floor is full, else max(d + n, 0). Only the low N_W bits are
// added, because d + n is negative whenever d is below -(1 << N_W).
function [N_W-1:0] floor_part;
  input [OVR_W-1:0] diff;
  input [N_W-1:0] n;
  reg [N_W:0] low;
  begin
    low = {1'b0, diff[N_W-1:0]} + {1'b0, n};
    floor_part = !diff[OVR_W-1] ? n : ((&diff[OVR_W-1:N_W]) && low[N_W]) ? low[N_W-1:0] : {N_W{1'b0}};
  end
endfunction

// The shift is moved from the free count onto the queue's own count, so it
// stays off the loop through the shared total. For alpha >= 0,
// su < free << alpha exactly when (su >> alpha) < free, and the 15-bit
// saturation only fails su == CNT_MAX. For alpha < 0, su < free >> -alpha
// exactly when ((su + 1) << -alpha) - 1 < free, which is written as the
// shifted count with ones shifted in, so no carry chain follows the select.
// The top bit flags su full.
function [KEY_W:0] shared_key;
  input [CNT_W-1:0] used;
  input [KP_ALPHA_W-1:0] alpha;
  reg [KEY_W-1:0] wide;
  reg [KP_ALPHA_W-1:0] alpha_neg;
  begin
    wide = {{(KEY_W - CNT_W) {1'b0}}, used};
    alpha_neg = -alpha;
    shared_key = {
      !alpha[KP_ALPHA_W-1] && (used == CNT_MAX),
      alpha[KP_ALPHA_W-1] ? ((wide << alpha_neg) | ~({KEY_W{1'b1}} << alpha_neg)) : wide >> alpha[KP_ALPHA_W-2:0]
    };
  end
endfunction

// Against free = max(pool - shared_total, 0), key < free is
// key + total - pool < 0 and r <= free (r > 0) is r + total - pool - 1 < 0.
// Each is the sign of one carry-save sum, so the loop through the shared
// total holds a single carry chain.
function shared_check;
  input [CNT_W-1:0] total;
  input [CNT_W-1:0] pool;
  input [N_W-1:0] r;
  input [KEY_W:0] key;
  reg [SUM_W-1:0] total_wide;
  reg [SUM_W-1:0] pool_inv;
  reg [SUM_W-1:0] key_wide;
  reg [SUM_W-1:0] r_wide;
  reg [SUM_W-1:0] key_sum;
  reg [SUM_W-1:0] r_sum;
  begin
    total_wide = {{(SUM_W - CNT_W) {1'b0}}, total};
    pool_inv = ~{{(SUM_W - CNT_W) {1'b0}}, pool};
    key_wide = {{(SUM_W - KEY_W) {1'b0}}, key[KEY_W-1:0]};
    r_wide = {{(SUM_W - N_W) {1'b0}}, r};
    key_sum = (key_wide ^ total_wide ^ pool_inv) +
        {((key_wide[SUM_W-2:0] & total_wide[SUM_W-2:0]) |
          (key_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0]) |
          (total_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0])), 1'b1};
    r_sum = (r_wide ^ total_wide ^ pool_inv) +
        {((r_wide[SUM_W-2:0] & total_wide[SUM_W-2:0]) |
          (r_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0]) |
          (total_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0])), 1'b0};
    shared_check = (r == {N_W{1'b0}}) || (r_sum[SUM_W-1] && !key[KEY_W] && key_sum[SUM_W-1]);
  end
endfunction
