// Reference model records in software terms

typedef longint unsigned cycle_t;

parameter int unsigned NUM_LINES = 2;
parameter int unsigned LINE_A = 0;
parameter int unsigned LINE_B = 1;

// Estimator field widths
parameter int unsigned S_W = 50;
parameter int unsigned MU_W = 62;
parameter int unsigned V_W = 54;
parameter int unsigned E_W = 63;
parameter int unsigned D_W = 28;
parameter int unsigned D2_W = 54;
parameter int unsigned RHS_W = 62;
parameter int unsigned EST_FRAC = 12;
parameter longint D_MAX = (64'sd1 <<< (D_W - 1)) - 1;
parameter int unsigned W_MAX = 65535;

// Pair FSM states as the model tracks them
typedef enum int {
  PST_FLAT,
  PST_LONG,
  PST_SHORT,
  PST_PENDING,
  PST_COOLDOWN,
  PST_LEGGED
} pair_state_e;

// Pair configuration as software writes it
typedef struct {
  bit enable;
  int unsigned slot_a;
  int unsigned slot_b;
  int beta;
  int unsigned k;
  int unsigned theta_in;
  int unsigned theta_out;
  longint unsigned seed_var;
  int unsigned warm_len;
  int unsigned qty_a;
  int unsigned qty_b;
  int unsigned hedge_tol;
  int unsigned cooldown;
  int unsigned rate;
  int unsigned burst;
} ref_pair_cfg_t;

// Global risk and FSM values
typedef struct {
  longint unsigned band;
  int unsigned max_qty;
  longint unsigned gross_limit;
  int unsigned rate;
  int unsigned burst;
  int unsigned pend_timeout;
  bit kill_on_legged;
} ref_risk_cfg_t;

// Estimator inputs of one pair, fixed point as stored
typedef struct {
  int beta;
  int unsigned k;
  int unsigned theta_in2;
  int unsigned theta_out2;
  longint unsigned seed_var;
  int unsigned warm_len;
} ref_est_cfg_t;

typedef struct {
  bit valid_a;
  bit valid_b;
  bit seeded;
  longint mid_a;
  longint mid_b;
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

// One message of the in-order stream
class ut_ref_msg;
  seq_t seq;
  int unsigned msg_idx;
  msg_type_e mtype;
  int unsigned line;
  inst_id_t inst_id;
  logic [31:0] word[$];
  cycle_t field_cycle[$];
  bit good;
  verdict_e verdict;
endclass

// One frame on one line, every word stamped with its port cycle
class ut_ref_frame;
  int unsigned line;
  byte unsigned data[$];
  cycle_t word_cycle[$];
  bit mac_err;
endclass

// One expected two-leg order group
class ut_ref_group;
  order_id_t order_id;
  int unsigned pair;
  action_e action;
  epoch_t epoch;
  seq_t seq;
  int unsigned msg_idx;
  int unsigned lane;
  int unsigned slot[2];
  inst_id_t inst_id[2];
  side_e side[2];
  int unsigned qty[2];
  price_t price[2];
  mid_t mid[2];
  logic [ORD_W-1:0] record[2];
  cycle_t decisive_cycle;
endclass

// Groups triggered by one frame, ended by one last beat
class ut_ref_burst;
  ut_ref_group group[$];
  seq_t seq;
  bit abort;
  bit killed;
  verdict_e verdict;
endclass

// Every decision, sent or not, as the log records it
class ut_ref_decision;
  order_id_t order_id;
  int unsigned pair;
  action_e action;
  epoch_t epoch;
  seq_t seq;
  int unsigned msg_idx;
  outcome_e outcome;
  reject_e reason;
endclass
