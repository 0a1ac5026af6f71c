// Classifies the four slots of a bucket against the aggressor in one pass.
// A slot is a hole, covered by a mass-cancel filter that the aggressor is
// subject to, an own order (the aggressor's policy decides its action) or a
// trade. Coverage wins over ownership because a covered order never takes part
// in an STP action.
module ldw_stp
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
(
    input  scope_e                        scope,
    input  policy_e                       policy,
    input  part_t                         participant,
    input  firm_t                         firm,
    input  stp_key_t                      stp_key,
    input  gen_t                          generation,
    input  instr_t                        instrument,
    input  filter_t                       filters         [FILTER_COUNT],
    input  slot_attr_t   [SLOT_COUNT-1:0] attr,
    input  slot_status_t [SLOT_COUNT-1:0] status,
    output slot_action_e [SLOT_COUNT-1:0] action,
    output gen_t         [SLOT_COUNT-1:0] cover_generation
);

  logic [FILTER_COUNT-1:0] applies;
  logic [FILTER_COUNT-1:0] older[FILTER_COUNT];
  logic [FILTER_COUNT-1:0] hit[SLOT_COUNT];
  logic [SLOT_COUNT-1:0] own;
  slot_action_e own_action;

  // Filters the aggressor is subject to, and their relative age
  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      applies[f] = filters[f].valid && !gen_older(generation, filters[f].generation);
      for (int o = 0; o < FILTER_COUNT; o++) begin
        older[f][o] = gen_older(filters[o].generation, filters[f].generation);
      end
    end
  end

  // Coverage per slot and filter
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        logic in_scope;
        unique case (filters[f].scope)
          MC_PARTICIPANT: in_scope = attr[s].participant == filters[f].value;
          MC_FIRM: in_scope = attr[s].firm == filters[f].value;
          MC_STP_KEY: in_scope = attr[s].stp_key == filters[f].value;
          MC_FAULTED: in_scope = 1'b0;
          default: in_scope = instrument == filters[f].instrument;
        endcase
        hit[s][f] = applies[f] && in_scope && gen_older(attr[s].stamp, filters[f].generation);
      end
    end
  end

  // Oldest covering filter names the mass cancel in the record. Filters of
  // equal generation never coexist, so index order only breaks ties that
  // cannot happen.
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      cover_generation[s] = '0;
      for (int f = FILTER_COUNT - 1; f >= 0; f--) begin
        if (hit[s][f] && ((hit[s] & older[f]) == '0)) begin
          cover_generation[s] = filters[f].generation;
        end
      end
    end
  end

  // Ownership in the snapshot scope
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      unique case (scope)
        SCOPE_PARTICIPANT: own[s] = attr[s].participant == participant;
        SCOPE_FIRM: own[s] = attr[s].firm == firm;
        default: own[s] = (attr[s].stp_key == stp_key) && (stp_key != '0);
      endcase
    end
  end

  always_comb begin
    unique case (policy)
      POL_CANCEL_OLDEST: own_action = ACT_CANCEL_OLDEST;
      POL_CANCEL_BOTH: own_action = ACT_CANCEL_BOTH;
      POL_DECREMENT: own_action = ACT_DECREMENT;
      POL_SKIP: own_action = ACT_SKIP;
      default: own_action = ACT_CANCEL_NEWEST;
    endcase
  end

  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (!status[s].valid) begin
        action[s] = ACT_HOLE;
      end else if (hit[s] != '0) begin
        action[s] = ACT_COVERED;
      end else if (own[s]) begin
        action[s] = own_action;
      end else begin
        action[s] = ACT_TRADE;
      end
    end
  end

endmodule
