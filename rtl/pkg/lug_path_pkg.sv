package lug_path_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  // per-path record
  localparam int unsigned ScoreW = 4;
  localparam int unsigned LossW = 2;
  localparam logic [ScoreW-1:0] ScoreMax = '1;
  localparam int unsigned RaiseMax = 4;
  localparam int unsigned DecayW = 4;
  // sum of the scores of a QP's paths, and that sum plus threshold times count
  localparam int unsigned ScoreSumW = ScoreW + PathW;
  localparam int unsigned BoundW = ScoreSumW + 1;
  localparam int unsigned CountW = PathW + 1;

  // configuration rows of TblPathProfile beyond the entries
  localparam int unsigned ProfileEntries = NumPathProfiles * PathsPerProfile;
  localparam int unsigned ProfileSetBase = ProfileEntries;
  localparam int unsigned UnitSetRow = ProfileEntries + NumPathProfiles;
  localparam int unsigned ProfEntryW = $clog2(ProfileEntries);

  // peer lookup, four ways per set
  localparam int unsigned PeerWays = 4;
  localparam int unsigned PeerWayW = 2;
  localparam int unsigned PeerSets = NumPeers / 2;
  localparam int unsigned PeerSetW = $clog2(PeerSets);

  // timers count ticks of glb_i.tick_cycles
  localparam int unsigned TickW = 16;

  // unit totals in TblStats row NumQp
  localparam int unsigned NumTotals = 16;
  localparam int unsigned TotCmd = 0;
  localparam int unsigned TotNoPath = 1;
  localparam int unsigned TotMarker = 2;
  localparam int unsigned TotGateClose = 3;
  localparam int unsigned TotGateOpen = 4;
  localparam int unsigned TotSkip = 5;
  localparam int unsigned TotSkipRecover = 6;
  localparam int unsigned TotAssumedBad = 7;
  localparam int unsigned TotProbeSent = 8;
  localparam int unsigned TotProbeReply = 9;
  localparam int unsigned TotPsSent = 10;
  localparam int unsigned TotPsApplied = 11;
  localparam int unsigned TotPsStale = 12;
  localparam int unsigned TotPsUnknown = 13;
  localparam int unsigned TotPsAcked = 14;
  localparam int unsigned TotEvtDrop = 15;

  typedef struct packed {
    path_state_e       state;
    logic [LossW-1:0]  loss;
    logic [ScoreW-1:0] score;
  } path_entry_t;

  typedef path_entry_t [PathsPerProfile-1:0] path_row_t;

  localparam path_entry_t PathReset = '{state: PathGood, loss: '0, score: '0};

  typedef struct packed {
    logic [DecayW-1:0]    sacks;
    logic                 closed;
    logic [PathW-1:0]     probe_ptr;
    logic [PathW-1:0]     ptr;
    logic [15:0]          peer;
    logic [PathProfW-1:0] profile;
  } path_meta_t;

  // one bit per entry of a profile on each plane; an entry is valid when
  // exactly one plane holds it
  typedef logic [NumPlanes-1:0][PathsPerProfile-1:0] plane_masks_t;
  typedef logic [NumPlanes-1:0][31:0] plane_counts_t;

  typedef struct packed {
    logic [ScoreW-1:0] score_limit;
    logic [ScoreW-1:0] skip_rotations;
    logic [LossW-1:0]  loss_limit;
    logic [3:0]        min_good;
    logic [DecayW-1:0] decay_sacks;
  } prof_set_t;

  localparam prof_set_t ProfSetReset = '{
      score_limit: 4'd4,
      skip_rotations: 4'd4,
      loss_limit: 2'd2,
      min_good: 4'd2,
      decay_sacks: 4'd8
  };
  localparam logic [TickW-1:0] ProbeIntervalReset = 16'd16;
  localparam logic [TickW-1:0] PsIntervalReset = 16'd8;

  typedef struct packed {
    logic             valid;
    logic [PeerW-1:0] peer;
    logic [127:0]     gid;
  } peer_way_t;

  typedef peer_way_t [PeerWays-1:0] peer_set_t;

  typedef enum logic [3:0] {
    PopCmd        = 4'd0,
    PopEvt        = 4'd1,
    PopQp         = 4'd2,
    PopWalk       = 4'd3,
    PopProbe      = 4'd4,
    PopProbeReply = 4'd5,
    PopPsRx       = 4'd6,
    PopPsReply    = 4'd7,
    PopPsSend     = 4'd8,
    PopCfg        = 4'd9,
    PopDrop       = 4'd10
  } path_op_e;

  // operation carried down the pipeline; the command itself waits in a FIFO
  typedef struct packed {
    path_op_e             kind;
    logic [QpW-1:0]       qp;
    logic [PathW-1:0]     path;
    cmd_kind_e            cmd_kind;
    logic                 avoid_valid;
    logic [PathW-1:0]     avoid_path;
    path_evt_kind_e       evt_kind;
    logic [7:0]           weight;
    qp_state_e            qp_state;
    logic [PeerW-1:0]     peer;
    logic [PlaneIdxW-1:0] plane;
    logic                 send;
    logic                 rows;
  } path_op_t;

  // operands of the decision stage, read and forwarded by stages 1 and 2
  typedef struct packed {
    path_op_t                   op;
    path_row_t                  row;
    path_meta_t                 meta;
    plane_counts_t              stats;
    plane_counts_t              stats_inc;
    plane_masks_t               masks;
    logic [PathsPerProfile-1:0] valid_mask;
    logic [PathsPerProfile-1:0] usable_mask;
    logic [PathsPerProfile-1:0] selectable;
    logic [PathsPerProfile-1:0] pick_mask;
    logic                       recover;
    logic [ScoreW-1:0]          raised;
    logic [BoundW-1:0]          skip_lhs;
    logic [BoundW-1:0]          skip_bound;
    logic                       plane_spare;
    prof_set_t                  prof_set;
    peer_set_t                  set_rdata;
    logic [PeerSetW-1:0]        peer_set;
    logic                       hit;
    logic [PeerW-1:0]           hit_peer;
    logic                       free_found;
    logic [PeerWayW-1:0]        free_way;
  } path_operands_t;

  // decisions of stage 3 that the output stage acts on
  typedef struct packed {
    path_op_t             op;
    logic [PathW-1:0]     pick;
    logic [PlaneIdxW-1:0] plane;
    logic                 no_path;
    logic [PeerW-1:0]     peer;
    logic                 gate_push;
    logic                 gate_open;
    logic                 ctrl_push;
    logic                 evt_push;
    evt_t                 evt;
    logic                 rsp_err;
    logic [CfgRowW-1:0]   rsp_rdata;
    logic                 rsp_ev;
  } path_results_t;

  // XOR fold of the GID into a set index
  function automatic logic [PeerSetW-1:0] peer_hash(input logic [127:0] gid);
    logic [PeerSetW-1:0] fold;
    fold = '0;
    for (int unsigned b = 0; b < 128; b++) begin
      fold[b%PeerSetW] ^= gid[b];
    end
    return fold;
  endfunction

  // balanced adder trees over the 64 paths of a row
  function automatic logic [ScoreSumW-1:0] score_total(input path_row_t row,
                                                       input logic [PathsPerProfile-1:0] mask);
    logic [PathsPerProfile-1:0][ScoreSumW-1:0] level;
    for (int unsigned p = 0; p < PathsPerProfile; p++) begin
      level[p] = mask[p] ? ScoreSumW'(row[p].score) : '0;
    end
    for (int unsigned width = PathsPerProfile / 2; width >= 1; width = width / 2) begin
      for (int unsigned p = 0; p < width; p++) begin
        level[p] = level[2*p] + level[2*p+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [CountW-1:0] count_ones(input logic [PathsPerProfile-1:0] bits);
    logic [PathsPerProfile-1:0][CountW-1:0] level;
    for (int unsigned p = 0; p < PathsPerProfile; p++) begin
      level[p] = CountW'(bits[p]);
    end
    for (int unsigned width = PathsPerProfile / 2; width >= 1; width = width / 2) begin
      for (int unsigned p = 0; p < width; p++) begin
        level[p] = level[2*p] + level[2*p+1];
      end
    end
    return level[0];
  endfunction

  // 16-bit serial comparison, a is newer than b
  function automatic logic seq_newer(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] diff;
    diff = a - b;
    return diff != '0 && !diff[15];
  endfunction

  function automatic logic [TickW-1:0] tick_sat(input logic [TickW-1:0] value);
    return (value == '0) ? TickW'(1) : value;
  endfunction

endpackage
