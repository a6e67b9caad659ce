// Reference model records in software terms

typedef longint unsigned cycle_t;

parameter int unsigned NUM_LINES = 2;

// Estimator field widths
parameter int unsigned S_W = 50;
parameter int unsigned MU_W = 62;
parameter int unsigned V_W = 54;
parameter int unsigned E_W = 63;
parameter int unsigned D_W = 28;
parameter int unsigned RHS_W = 62;
parameter int unsigned EST_FRAC = 12;
parameter longint D_MAX = (64'sd1 <<< (D_W - 1)) - 1;
parameter int unsigned W_MAX = 65535;
parameter longint WEIGHT_ONE = 64'sd1 <<< WEIGHT_FRAC;

// Pair FSM states
typedef enum int {
  PST_FLAT,
  PST_LONG,
  PST_SHORT,
  PST_PENDING,
  PST_COOLDOWN
} pair_state_e;

// Checked results of risk
typedef enum int {
  RISK_PASS,
  RISK_PASS_BASKET,
  RISK_REJECT
} risk_result_e;

// Pair configuration as software writes it, with the derived words
typedef struct {
  bit enable;
  bit weighted;
  int unsigned slot_a;
  int unsigned slot_b;
  int beta;
  int unsigned k;
  int unsigned theta_in;
  int unsigned theta_out;
  int unsigned size;
  int unsigned hedge_tol;
  int unsigned warm_len;
  int unsigned cooldown;
  longint unsigned seed_var;
  int unsigned rate;
  int unsigned burst;
  int unsigned gen;
  int unsigned qty_b;
  bit beta_neg;
  bit basket;
  int unsigned slot_c;
  int beta_c;
  int unsigned qty_c;
  bit beta_c_neg;
} ref_pair_cfg_t;

// Global risk values
typedef struct {
  longint unsigned band;
  int unsigned max_qty;
  longint unsigned gross_limit;
  int unsigned rate;
  int unsigned burst;
} ref_risk_cfg_t;

// Estimator inputs of one entry, fixed point as stored. beta_c is zero for
// a pair.
typedef struct {
  bit basket;
  int beta;
  int beta_c;
  int unsigned k;
  int unsigned theta_in2;
  int unsigned theta_out2;
  longint unsigned seed_var;
  int unsigned warm_len;
} ref_est_cfg_t;

typedef struct {
  bit valid_a;
  bit valid_b;
  bit valid_c;
  bit seeded;
  longint mid_a;
  longint mid_b;
  longint mid_c;
  longint mu;
  longint unsigned v;
  int unsigned w;
} ref_est_state_t;

// What one pair update computed
typedef struct {
  bit sampled;
  bit seeding;
  bit warm;
  longint s;
  longint e;
  longint d;
  longint unsigned d2;
  longint unsigned rhs_in;
  longint unsigned rhs_out;
  sig_e sig;
} ref_est_out_t;

// One leg quote as an entry keeps it, with the quantities of its BBO
typedef struct {
  int unsigned slot;
  inst_id_t inst_id;
  int bid;
  int ask;
  int unsigned bid_qty;
  int unsigned ask_qty;
} ref_quote_t;

// One pair update as the book sends it to the estimator, with the mid of
// the entry's own kind in units of 2^-12 half tick. Bad frames' updates are
// included, as the design's pair-update stream carries them.
typedef struct {
  seq_t seq;
  int unsigned msg_idx;
  frame_id_t frame_id;
  int unsigned pair;
  int unsigned fanout_lane;
  leg_mask_t legs;
  bit weighted;
  int bid;
  int ask;
  int unsigned bid_qty;
  int unsigned ask_qty;
  longint mid;
  bit sampled;
  cycle_t cycle;
} ref_pair_mid_t;

// One frame on one line, every 32-bit word stamped with its port cycle
class ut_ref_frame;
  int unsigned line;
  byte unsigned data[$];
  cycle_t word_cycle[$];
  bit mac_err;
endclass

// One expected order group of two or three legs; leg c is meaningful only
// when legs is 3
class ut_ref_group;
  order_id_t order_id;
  int unsigned pair;
  action_e action;
  int unsigned legs;
  epoch_t epoch;
  seq_t seq;
  int unsigned msg_idx;
  frame_id_t frame_id;
  int unsigned lane;
  int unsigned fanout_lane;
  msg_tag_t tag;
  int unsigned slot[NUM_LEGS];
  inst_id_t inst_id[NUM_LEGS];
  side_e side[NUM_LEGS];
  int unsigned qty[NUM_LEGS];
  int price[NUM_LEGS];
  longint mid[NUM_LEGS];
  logic [ORD_W-1:0] record[NUM_LEGS];
  // Port cycle of the decisive ask price's last byte, and the cycle of the
  // decision on the FSM's output
  cycle_t decisive_cycle;
  cycle_t decide_cycle;
  // Cycle risk presented its result, as the model times it
  cycle_t result_cycle;
endclass

// Groups of one frame, ended by one last beat. A reset flush is a burst with
// no groups and abort set. A burst cut by kill keeps the count of record
// beats loaded before its zero beat.
class ut_ref_burst;
  ut_ref_group group[$];
  int unsigned beats;
  seq_t seq;
  frame_id_t frame_id;
  bit abort;
  bit killed;
  bit flush;
  verdict_e verdict;
endclass

// Every decision with its outcome, which is also its decision-log record.
// The cycle is that of the outcome as the model times it, and index keeps
// outcomes of one cycle in the order the model made them.
class ut_ref_decision;
  order_id_t order_id;
  int unsigned pair;
  action_e action;
  int unsigned legs;
  epoch_t epoch;
  seq_t seq;
  int unsigned msg_idx;
  frame_id_t frame_id;
  int unsigned lane;
  msg_tag_t tag;
  outcome_e outcome;
  reject_e reason;
  bit from_risk;
  int unsigned member;
  cycle_t decide_cycle;
  cycle_t cycle;
  longint unsigned index;
endclass
