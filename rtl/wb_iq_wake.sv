module wb_iq_wake
  import wb_pkg::*;
#(
    parameter int                  NUM_TAGS  = 2,
    parameter logic [NUM_WAKE-1:0] WAKE_EN   = '1,
    parameter bit                  INT_ONLY  = 1'b0,
    parameter bit                  KILL_DROP = 1'b0
) (
    input wake_t   [NUM_WAKE-1:0] i_wake,
    input poison_t                i_poison_kill,
    input poison_t                i_poison_clear,

    input ptag_t [NUM_TAGS-1:0] i_tag,

    // a slot wakes the tag, its poison meets poison_kill, its poison less poison_clear.
    // with KILL_DROP a slot whose poison meets poison_kill wakes nothing and o_killed is 0.
    output logic    [NUM_TAGS-1:0] o_hit,
    output logic    [NUM_TAGS-1:0] o_killed,
    output poison_t [NUM_TAGS-1:0] o_poison
);

  localparam int INDEX_W = PTAG_W - 1;

  // everything that depends on the slot alone is formed once and shared by all tags
  logic    [NUM_WAKE-1:0] slot_live;
  logic    [NUM_WAKE-1:0] slot_killed;
  poison_t [NUM_WAKE-1:0] slot_poison;

  always_comb begin
    for (int k = 0; k < NUM_WAKE; k++) begin
      logic carries;
      carries = LOAD_SPEC_EN && WAKE_POISON_EN[k];
      slot_killed[k] = carries && |(i_wake[k].poison & i_poison_kill);
      slot_live[k] = WAKE_EN[k] && i_wake[k].valid && !(INT_ONLY && i_wake[k].tag[PTAG_W-1])
                     && !(KILL_DROP && slot_killed[k]);
      slot_poison[k] = carries ? i_wake[k].poison & ~i_poison_clear : '0;
    end
  end

  // an integer-only tag skips the domain bit, which the slot has already checked
  always_comb begin
    for (int n = 0; n < NUM_TAGS; n++) begin
      logic [NUM_WAKE-1:0] match;
      for (int k = 0; k < NUM_WAKE; k++) begin
        match[k] = slot_live[k] && (INT_ONLY ?
            (i_wake[k].tag[INDEX_W-1:0] == i_tag[n][INDEX_W-1:0]) : (i_wake[k].tag == i_tag[n]));
      end
      o_hit[n] = |match;
      o_killed[n] = !KILL_DROP && |(match & slot_killed);
      o_poison[n] = '0;
      for (int k = 0; k < NUM_WAKE; k++) begin
        o_poison[n] |= match[k] ? slot_poison[k] : '0;
      end
    end
  end

endmodule
