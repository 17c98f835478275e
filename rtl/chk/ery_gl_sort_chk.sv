// Global lists checker

module ery_gl_sort_chk
  import ery_pkg::*;
  import ery_gl_pkg::*;
#(
    parameter int JET_DELAY = 7,
    parameter int OBJ_DELAY = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                                    beat_valid,
    input logic [GL_BEAT_IDX_W-1:0]                beat_index,
    input logic [     GL_TAG_W-1:0]                beat_tag,
    input logic                                    beat_first,
    input logic [    GL_INPUTS-1:0][GL_BEAT_W-1:0] beat_data,

    input logic                         jet_valid,
    input logic    [      GL_TAG_W-1:0] jet_tag,
    input logic                         jet_first,
    input gl_jet_t [       GL_JETS-1:0] jets,
    input logic    [GL_JET_COUNT_W-1:0] jet_count,
    input logic                         obj_valid,
    input logic    [      GL_TAG_W-1:0] obj_tag,
    input logic                         obj_first,
    input gl_eg_t  [        GL_EGS-1:0] egs,
    input logic    [ GL_EG_COUNT_W-1:0] eg_count,
    input gl_tau_t [       GL_TAUS-1:0] taus,
    input logic    [GL_TAU_COUNT_W-1:0] tau_count,
    input gl_lrj_t [       GL_LRJS-1:0] lrjs,
    input logic    [GL_LRJ_COUNT_W-1:0] lrj_count
);

  // Jets, e/gamma, taus and large-radius jets
  localparam int LISTS = 4;
  localparam int LANES = GL_BEAT_W / 32;
  localparam int LIST_MAX = GL_JETS;
  localparam int ITEM_MAX = GL_JET_SLOT_W;
  localparam int ET_MAX = WSUM_W;
  localparam int RANK_W = $clog2(GL_INPUTS * LIST_MAX + 1);
  localparam int COUNT_MAX_W = GL_JET_COUNT_W;

  // The lists must leave by E + 12 and E + 16. Beat 1 is on the beat interface in E + 3.
  localparam int JET_LIMIT = 9;
  localparam int OBJ_LIMIT = 13;

  if (JET_DELAY > JET_LIMIT || OBJ_DELAY > OBJ_LIMIT) begin : g_late
    $error("list latency beyond the stage's budget");
  end

  function automatic int slots_of(int list);
    case (list)
      0: return GL_JETS;
      1: return GL_EGS;
      2: return GL_TAUS;
      default: return GL_LRJS;
    endcase
  endfunction

  function automatic int first_beat_of(int list);
    case (list)
      0: return IN_JET_BEAT;
      1: return IN_EG_BEAT;
      2: return IN_TAU_BEAT;
      default: return IN_LRJ_BEAT;
    endcase
  endfunction

  function automatic int et_width_of(int list);
    case (list)
      0: return WSUM_W;
      1: return EG_ET_W;
      2: return TAU_ET_W;
      default: return LRJ_ET_W;
    endcase
  endfunction

  function automatic int slot_width_of(int list);
    case (list)
      0: return JET_W;
      1: return EG_W;
      2: return TAU_W;
      default: return LRJET_W;
    endcase
  endfunction

  // Global slot from a lane: drop the valid bit and put the input above the core phi
  function automatic logic [ITEM_MAX-1:0] global_slot(int list, int source, logic [31:0] lane);
    automatic int et_width = et_width_of(list);
    automatic int width = slot_width_of(list);
    automatic logic [ITEM_MAX-1:0] item = '0;
    for (int b = 1; b < width; b++) begin
      if (b <= et_width + PHI_W) begin
        item[b-1] = lane[b];
      end else begin
        item[b-1+INSTANCE_W] = lane[b];
      end
    end
    for (int b = 0; b < INSTANCE_W; b++) begin
      item[et_width+PHI_W+b] = source[b];
    end
    return item;
  endfunction

  function automatic logic [ET_MAX-1:0] et_of(int list, logic [ITEM_MAX-1:0] item);
    return item[ET_MAX-1:0] & ET_MAX'((1 << et_width_of(list)) - 1);
  endfunction

  function automatic int source_of(int list, logic [ITEM_MAX-1:0] item);
    return int'(item[et_width_of(list)+PHI_W+:INSTANCE_W]);
  endfunction

  logic [LISTS-1:0][GL_INPUTS-1:0][LIST_MAX-1:0] seen_present;
  logic [ITEM_MAX-1:0] seen_item[LISTS][GL_INPUTS][LIST_MAX];
  logic [GL_TAG_W-1:0] seen_jet_tag;
  logic seen_jet_first;
  logic [GL_TAG_W-1:0] seen_obj_tag;
  logic seen_obj_first;
  logic [JET_DELAY:1] jet_due;
  logic [OBJ_DELAY:1] obj_due;
  int since_start;

  logic [LISTS-1:0] list_valid;
  logic [LISTS-1:0][COUNT_MAX_W-1:0] list_count;
  logic [ITEM_MAX-1:0] list_item[LISTS][LIST_MAX];

  logic [RANK_W-1:0] rank[LISTS][GL_INPUTS][LIST_MAX];
  logic [LISTS-1:0] count_ok;
  logic [LISTS-1:0] ordered;
  logic [LISTS-1:0] tail_zero;
  logic [LISTS-1:0] known;
  logic [LISTS-1:0] kept_once;
  logic [LISTS-1:0] placed;
  logic [LISTS-1:0] all_full;
  logic [LISTS-1:0] tie_listed;
  logic [LISTS-1:0] zero_beside_empty;

  // Record the objects and the tag of each crossing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jet_due     <= '0;
      obj_due     <= '0;
      since_start <= GL_BEATS;
    end else begin
      jet_due <= {jet_due[JET_DELAY-1:1], beat_valid && beat_index == GL_BEAT_IDX_W'(IN_JET_BEAT)};
      obj_due <= {obj_due[OBJ_DELAY-1:1], beat_valid && beat_index == GL_BEAT_IDX_W'(IN_JET_BEAT)};
      if (since_start < GL_BEATS) begin
        since_start <= since_start + 1;
      end
      if (beat_valid && beat_index == '0) begin
        since_start <= 1;
      end
      if (beat_valid && beat_index == GL_BEAT_IDX_W'(IN_JET_BEAT)) begin
        seen_jet_tag   <= beat_tag;
        seen_jet_first <= beat_first;
      end
      if (beat_valid && beat_index == GL_BEAT_IDX_W'(IN_LRJ_BEAT)) begin
        seen_obj_tag   <= beat_tag;
        seen_obj_first <= beat_first;
      end
      if (beat_valid) begin
        for (int list = 0; list < LISTS; list++) begin
          for (int i = 0; i < GL_INPUTS; i++) begin
            for (int l = 0; l < LANES; l++) begin
              automatic int s = (int'(beat_index) - first_beat_of(list)) * LANES + l;
              if (int'(beat_index) >= first_beat_of(list) && s < slots_of(list)) begin
                seen_present[list][i][s] <= beat_data[i][32*l];
                seen_item[list][i][s] <= global_slot(list, i, beat_data[i][32*l+:32]);
              end
            end
          end
        end
      end
    end
  end

  // Gather the four lists
  always_comb begin
    list_valid = {obj_valid, obj_valid, obj_valid, jet_valid};
    list_count = {
      COUNT_MAX_W'(lrj_count), COUNT_MAX_W'(tau_count), COUNT_MAX_W'(eg_count), jet_count
    };
    for (int k = 0; k < LIST_MAX; k++) begin
      list_item[0][k] = jets[k];
      list_item[1][k] = k < GL_EGS ? ITEM_MAX'(egs[k%GL_EGS]) : '0;
      list_item[2][k] = k < GL_TAUS ? ITEM_MAX'(taus[k%GL_TAUS]) : '0;
      list_item[3][k] = k < GL_LRJS ? ITEM_MAX'(lrjs[k%GL_LRJS]) : '0;
    end
  end

  // Rank every recorded object by the full order: valid, ET, input, slot
  always_comb begin
    for (int list = 0; list < LISTS; list++) begin
      for (int i = 0; i < GL_INPUTS; i++) begin
        for (int s = 0; s < LIST_MAX; s++) begin
          rank[list][i][s] = '0;
          for (int j = 0; j < GL_INPUTS; j++) begin
            for (int t = 0; t < slots_of(list); t++) begin
              automatic logic [ET_MAX-1:0] et_a = et_of(list, seen_item[list][i][s]);
              automatic logic [ET_MAX-1:0] et_b = et_of(list, seen_item[list][j][t]);
              if (seen_present[list][j][t]
                  && (et_b > et_a || (et_b == et_a && (j < i || (j == i && t < s))))) begin
                rank[list][i][s] += 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // Judge each list against the recorded crossing. Two objects with equal fields must be
  // listed as often as they rank below K.
  always_comb begin
    for (int list = 0; list < LISTS; list++) begin
      automatic int size = slots_of(list);
      automatic int total = 0;
      automatic int count = int'(list_count[list]);
      ordered[list] = 1'b1;
      tail_zero[list] = 1'b1;
      known[list] = 1'b1;
      kept_once[list] = 1'b1;
      placed[list] = 1'b1;
      all_full[list] = 1'b1;
      tie_listed[list] = 1'b0;
      zero_beside_empty[list] = 1'b0;
      for (int i = 0; i < GL_INPUTS; i++) begin
        for (int s = 0; s < size; s++) begin
          total += int'(seen_present[list][i][s]);
          all_full[list] &= seen_present[list][i][s];
        end
      end
      count_ok[list] = count == (total < size ? total : size);
      for (int k = 0; k < size; k++) begin
        if (k >= count && list_item[list][k] != '0) begin
          tail_zero[list] = 1'b0;
        end
        if (k + 1 < count) begin
          automatic logic [ET_MAX-1:0] et_high = et_of(list, list_item[list][k]);
          automatic logic [ET_MAX-1:0] et_low = et_of(list, list_item[list][k+1]);
          automatic int source_high = source_of(list, list_item[list][k]);
          automatic int source_low = source_of(list, list_item[list][k+1]);
          if (et_high < et_low || (et_high == et_low && source_high > source_low)) begin
            ordered[list] = 1'b0;
          end
          if (et_high == et_low && source_high != source_low) begin
            tie_listed[list] = 1'b1;
          end
        end
        if (k < count) begin
          automatic logic found = 1'b0;
          for (int i = 0; i < GL_INPUTS; i++) begin
            for (int s = 0; s < size; s++) begin
              if (seen_present[list][i][s] && seen_item[list][i][s] == list_item[list][k]) begin
                found = 1'b1;
              end
            end
          end
          known[list] &= found;
          if (k + 1 == count && count < size && et_of(list, list_item[list][k]) == '0) begin
            zero_beside_empty[list] = 1'b1;
          end
        end
      end
      for (int i = 0; i < GL_INPUTS; i++) begin
        for (int s = 0; s < size; s++) begin
          if (seen_present[list][i][s] && int'(rank[list][i][s]) < size) begin
            automatic int copies = 0;
            automatic int twins = 0;
            for (int k = 0; k < size; k++) begin
              if (k < count && list_item[list][k] == seen_item[list][i][s]) begin
                copies++;
              end
            end
            for (int j = 0; j < GL_INPUTS; j++) begin
              for (int t = 0; t < size; t++) begin
                if (seen_present[list][j][t] && int'(rank[list][j][t]) < size
                    && seen_item[list][j][t] == seen_item[list][i][s]) begin
                  twins++;
                end
              end
            end
            kept_once[list] &= copies == twins;
            placed[list] &= list_item[list][int'(rank[list][i][s])] == seen_item[list][i][s];
          end
        end
      end
    end
  end

  // Input stream
  a_crossing_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat_index == '0 |-> since_start >= GL_BEATS)
  else $error("beat 0 less than %0d cycles after the previous one", GL_BEATS);

  // Output timing and tags
  a_jet_timing :
  assert property (@(posedge clk) disable iff (!rst_n) jet_valid == jet_due[JET_DELAY])
  else
    $error("jet list valid %0b, expected %0b", $sampled(jet_valid), $sampled(jet_due[JET_DELAY]));

  a_obj_timing :
  assert property (@(posedge clk) disable iff (!rst_n) obj_valid == obj_due[OBJ_DELAY])
  else
    $error(
        "object lists valid %0b, expected %0b", $sampled(obj_valid), $sampled(obj_due[OBJ_DELAY])
    );

  a_jet_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    jet_valid |-> jet_tag == seen_jet_tag && jet_first == seen_jet_first)
  else $error("jet list tag %0d, expected %0d", jet_tag, seen_jet_tag);

  a_obj_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    obj_valid |-> obj_tag == seen_obj_tag && obj_first == seen_obj_first)
  else $error("object lists tag %0d, expected %0d", obj_tag, seen_obj_tag);

  // List contents
  for (genvar list = 0; list < LISTS; list++) begin : g_list
    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[list] |-> count_ok[list])
    else $error("list %0d count %0d is not min(K, valid objects)", list, list_count[list]);

    a_ordered :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[list] |-> ordered[list])
    else $error("list %0d out of order", list);

    a_tail_zero :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[list] |-> tail_zero[list])
    else $error("list %0d has a slot beyond its count that is not zero", list);

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[list] |-> known[list])
    else $error("list %0d holds an object that no input sent", list);

    a_kept_once :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[list] |-> kept_once[list])
    else $error("list %0d lost or repeated an object of rank below K", list);

    a_placed :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[list] |-> placed[list])
    else $error("list %0d holds an object away from its rank", list);
  end

  // Cover points of each list
  c_jet_full :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[0] && all_full[0]);

  c_jet_tie :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[0] && tie_listed[0]);

  c_jet_zero_et :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[0] && zero_beside_empty[0]);

  c_jet_empty :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[0] && list_count[0] == '0);

  c_eg_full :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[1] && all_full[1]);

  c_eg_tie :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[1] && tie_listed[1]);

  c_eg_zero_et :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[1] && zero_beside_empty[1]);

  c_eg_empty :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[1] && list_count[1] == '0);

  c_tau_full :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[2] && all_full[2]);

  c_tau_tie :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[2] && tie_listed[2]);

  c_tau_zero_et :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[2] && zero_beside_empty[2]);

  c_tau_empty :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[2] && list_count[2] == '0);

  c_lrj_full :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[3] && all_full[3]);

  c_lrj_tie :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[3] && tie_listed[3]);

  c_lrj_zero_et :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[3] && zero_beside_empty[3]);

  c_lrj_empty :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid[3] && list_count[3] == '0);

endmodule

bind ery_gl_sort ery_gl_sort_chk u_gl_sort_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beats.valid),
    .beat_index(beats.beat),
    .beat_tag(beats.tag),
    .beat_first(beats.first),
    .beat_data(beats.data),
    .jet_valid(lists.jet_valid),
    .jet_tag(lists.jet_tag),
    .jet_first(lists.jet_first),
    .jets(lists.jets),
    .jet_count(lists.jet_count),
    .obj_valid(lists.obj_valid),
    .obj_tag(lists.obj_tag),
    .obj_first(lists.obj_first),
    .egs(lists.egs),
    .eg_count(lists.eg_count),
    .taus(lists.taus),
    .tau_count(lists.tau_count),
    .lrjs(lists.lrjs),
    .lrj_count(lists.lrj_count)
);
