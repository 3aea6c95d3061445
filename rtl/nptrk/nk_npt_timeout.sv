// Tag state and completion timeout. Every tag is free, allocating, live or quarantined, and
// live and quarantined tags age by one per prescaled tick. A live tag that is not busy with a
// completion expires when its age reaches the limit, and a quarantined one is freed then.
// Two registered round-robin picks choose the next expiry and the next quarantine release, so
// each retires at most one tag per cycle without a scan and no tag waits behind the others
// for more than one turn. Under containment every live tag that is not busy counts as aged
// out, and a quiet expiry needs no room for its answer.
module nk_npt_timeout
  import nk_npt_pkg::*;
#(
    parameter  int unsigned TAGS  = 256,
    parameter  int unsigned LANES = 1,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,

    // settings
    input logic [PRESCALE_W-1:0] prescale,
    input logic prescale_write,
    input logic [AGE_W-1:0] limit,
    input logic [AGE_W-1:0] limit_next,

    // containment: retire every live tag, without an answer when quiet
    input logic force_expire,
    input logic quiet,

    // a tag becomes live
    input logic live_set,
    input logic [IDX_W-1:0] live_set_tag,

    // match stage, one lane per beat half
    input logic [LANES-1:0][IDX_W-1:0] head_tag,
    input logic [LANES-1:0][IDX_W-1:0] match_tag,
    output logic [LANES-1:0] match_live,
    output logic [LANES-1:0] match_quar,
    input logic [LANES-1:0] busy_set,
    input logic [LANES-1:0] busy_clear,
    input logic [LANES-1:0] release_tag,

    // expiry
    input logic expire_room,
    output logic expire_valid,
    output logic [IDX_W-1:0] expire_tag,

    // quarantine release
    output logic unquar_valid,
    output logic [IDX_W-1:0] unquar_tag,

    output logic [IDX_W:0] live_count
);

  logic [TAGS-1:0] live;
  logic [TAGS-1:0] busy;
  logic [TAGS-1:0] quar;
  logic [AGE_W-1:0] age[TAGS];
  logic [TAGS-1:0] aged_out;

  logic [PRESCALE_W-1:0] prescale_count;
  logic tick;
  logic tick_q;

  logic expire_hold;
  logic expire_cand_valid;
  logic [IDX_W-1:0] expire_cand;
  logic [TAGS-1:0] expire_cand_bit;
  logic unquar_cand_valid;
  logic [IDX_W-1:0] unquar_cand;
  logic [TAGS-1:0] unquar_cand_bit;

  // Prescaler, restarted by a write. The tick is registered before it reaches the ages,
  // because it fans out to every age counter.
  assign tick = (prescale_count + 1'b1) >= prescale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_count <= '0;
      tick_q <= 1'b0;
    end else begin
      tick_q <= tick;
      if (prescale_write || tick) begin
        prescale_count <= '0;
      end else begin
        prescale_count <= prescale_count + 1'b1;
      end
    end
  end

  // Ages. Each aged-out flag is registered from the next age and the next limit, so it equals
  // the compare of the current ones, and the limit's fanout and the compare stay off the picks.
  logic [ TAGS-1:0] age_clear;
  logic [ TAGS-1:0] age_step;
  logic [AGE_W-1:0] limit_below;

  assign limit_below = limit_next - 1'b1;

  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      age_clear[i] = (live_set && live_set_tag == IDX_W'(i)) || (expire_valid && expire_cand_bit[i]);
      age_step[i] = tick_q && (live[i] || quar[i]) && age[i] != '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_out <= '0;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        aged_out[i] <= !age_clear[i] && limit_next != '0 &&
            (age_step[i] ? age[i] >= limit_below : age[i] >= limit_next);
      end
    end
  end

  // With the timeout off, a quarantine left by containment ends at once.
  logic [TAGS-1:0] quar_done;
  logic [TAGS-1:0] expire_due;

  assign quar_done  = aged_out | {TAGS{limit == '0}};
  assign expire_due = aged_out | {TAGS{force_expire}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < TAGS; i++) age[i] <= '0;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        if (age_clear[i]) begin
          age[i] <= '0;
        end else if (age_step[i]) begin
          age[i] <= age[i] + 1'b1;
        end
      end
    end
  end

  // Candidates, one cycle ahead of their use. The current candidate is left out of the next
  // pick whether it acts or not, to keep its check off the pick's path. Each candidate is also
  // kept as a one-hot word, so that the mask, the check and the updates decode no index. An
  // expiry candidate held back for room stays the candidate, so it keeps its turn.
  assign expire_hold = expire_cand_valid && !(expire_room || quiet);

  // Containment and a timeout of zero reach every tag, so each pick searches the word with
  // and without them and they only choose the result.
  logic [TAGS-1:0] expire_aged;
  logic [TAGS-1:0] expire_all;
  logic [TAGS-1:0] unquar_aged;
  logic [TAGS-1:0] unquar_all;

  assign expire_aged = live & ~busy & aged_out & ~expire_cand_bit;
  assign expire_all  = live & ~busy & ~expire_cand_bit;
  assign unquar_aged = quar & aged_out & ~unquar_cand_bit;
  assign unquar_all  = quar & ~unquar_cand_bit;

  nk_npt_pick #(
      .TAGS(TAGS)
  ) u_expire_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(expire_aged),
      .req_alt(expire_all),
      .use_alt(force_expire),
      .hold(expire_hold),
      .valid(expire_cand_valid),
      .index(expire_cand),
      .onehot(expire_cand_bit)
  );

  nk_npt_pick #(
      .TAGS(TAGS)
  ) u_unquar_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(unquar_aged),
      .req_alt(unquar_all),
      .use_alt(limit == '0),
      .hold(1'b0),
      .valid(unquar_cand_valid),
      .index(unquar_cand),
      .onehot(unquar_cand_bit)
  );

  // A candidate was picked from last cycle's flags, so it is checked again before it acts.
  assign expire_valid = expire_cand_valid && (|(live & ~busy & expire_due & expire_cand_bit)) &&
      (expire_room || quiet);
  assign expire_tag = expire_cand;
  assign unquar_valid = unquar_cand_valid && (|(quar & quar_done & unquar_cand_bit));
  assign unquar_tag = unquar_cand;

  // match stage view. Only header beats read it, so the lookup takes the header's tag
  // straight from its register.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      match_live[lane] = live[head_tag[lane]];
      match_quar[lane] = quar[head_tag[lane]];
    end
  end

  // Flags, lane by lane, so a completion that ends in the low half and one of the same tag
  // that starts in the high half leave the tag busy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      busy <= '0;
      quar <= '0;
    end else begin
      if (live_set) live[live_set_tag] <= 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (busy_clear[lane]) busy[match_tag[lane]] <= 1'b0;
        if (busy_set[lane]) busy[head_tag[lane]] <= 1'b1;
        if (release_tag[lane]) live[match_tag[lane]] <= 1'b0;
      end
      for (int i = 0; i < TAGS; i++) begin
        if (expire_valid && expire_cand_bit[i]) begin
          live[i] <= 1'b0;
          quar[i] <= 1'b1;
        end
      end
      for (int i = 0; i < TAGS; i++) begin
        if (unquar_valid && unquar_cand_bit[i]) quar[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_count <= '0;
    end else begin
      live_count <= live_count + (IDX_W + 1)'(live_set) - (IDX_W + 1)'($countones(release_tag)) -
          (IDX_W + 1)'(expire_valid);
    end
  end

endmodule
