// Second agent editing page tables during traffic

`include "dz_defs.vh"

module dz_pte_agent
  import dz_bfm_pkg::*;
  import dz_tb_mem_pkg::*;
#(
    parameter int NUM_SLICES = 4
) (
    input logic clk,
    input logic rst,
    input longint unsigned cycle,

    // Write address channels watched for armed edits
    input logic [         NUM_SLICES-1:0] awvalid,
    input logic [         NUM_SLICES-1:0] awready,
    input logic [NUM_SLICES*`DZ_PA_W-1:0] awaddr
);

  // Scripted edit at a cycle
  typedef struct {
    longint unsigned when;
    longint unsigned addr;
    longint unsigned data;
  } edit_t;

  // Edit made when an AtomicCompare to an address is accepted
  typedef struct {
    longint unsigned addr;
    longint unsigned data;
  } armed_t;

  // Random edits pick one of a word's candidate values
  typedef struct {
    longint unsigned addr;
    longint unsigned values[$];
  } candidate_t;

  // Bits cleared in a word's value of the moment, at a cycle
  typedef struct {
    longint unsigned when;
    longint unsigned addr;
    longint unsigned mask;
  } clear_t;

  edit_t scripted[$];
  clear_t clears[$];
  armed_t armed[$];
  candidate_t candidates[$];
  int candidate_index[longint unsigned];
  int random_pct = 0;
  int race_pct = 0;
  int edits_done = 0;
  int armed_fired = 0;
  int race_edits = 0;

  // Leaves whose A and D bits the agent changes under their AtomicCompares
  bit ad_watched[longint unsigned];
  int ad_race_pct = 0;
  int ad_race_edits = 0;
  int ad_clears_done = 0;

  function automatic void edit_at(longint unsigned when, longint unsigned addr,
                                  longint unsigned data);
    edit_t edit;
    edit.when = when;
    edit.addr = addr;
    edit.data = data;
    scripted.push_back(edit);
  endfunction

  function automatic void edit_on_atomic(longint unsigned addr, longint unsigned data);
    armed_t edit;
    edit.addr = addr;
    edit.data = data;
    armed.push_back(edit);
  endfunction

  function automatic void clear_bits_at(longint unsigned when, longint unsigned addr,
                                        longint unsigned mask);
    clear_t clear;
    clear.when = when;
    clear.addr = addr;
    clear.mask = mask;
    clears.push_back(clear);
  endfunction

  function automatic void watch_ad(longint unsigned addr);
    ad_watched[addr] = 1'b1;
  endfunction

  function automatic void add_candidate(longint unsigned addr, longint unsigned values[$]);
    candidate_t candidate;
    candidate.addr   = addr;
    candidate.values = values;
    candidate_index[addr] = candidates.size();
    candidates.push_back(candidate);
  endfunction

  function automatic void clear_all();
    scripted.delete();
    clears.delete();
    ad_watched.delete();
    armed.delete();
    candidates.delete();
    candidate_index.delete();
    random_pct = 0;
    race_pct = 0;
    ad_race_pct = 0;
  endfunction

  function automatic void apply(longint unsigned addr, longint unsigned data);
    mem_write(addr, data, cycle);
    edits_done++;
  endfunction

  // Advance one cycle
  task automatic step();
    if (!rst) begin

      // Apply scripted edits that are due
      for (int i = 0; i < scripted.size(); i++) begin
        if (scripted[i].when <= cycle) begin
          apply(scripted[i].addr, scripted[i].data);
          scripted.delete(i);
          i--;
        end
      end

      // Clear bits that are due, keeping the rest of the word as it stands
      for (int i = 0; i < clears.size(); i++) begin
        if (clears[i].when <= cycle) begin
          apply(clears[i].addr, mem_read(clears[i].addr) & ~clears[i].mask);
          ad_clears_done++;
          clears.delete(i);
          i--;
        end
      end

      // Edit a PTE as its AtomicCompare is accepted, so the compare loses
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (awvalid[s] && awready[s]) begin
          longint unsigned addr = 64'(awaddr[s*`DZ_PA_W+:`DZ_PA_W]);
          for (int i = 0; i < armed.size(); i++) begin
            if (armed[i].addr == addr) begin
              apply(armed[i].addr, armed[i].data);
              armed.delete(i);
              armed_fired++;
              break;
            end
          end

          // Race a random candidate value against the compare
          if (race_pct > 0 && candidate_index.exists(addr) && $urandom_range(99) < race_pct) begin
            int pick = candidate_index[addr];
            int value = $urandom_range(candidates[pick].values.size() - 1);
            apply(addr, candidates[pick].values[value]);
            race_edits++;
          end

          // Set or clear A and D of a watched leaf as its compare is accepted, so it loses
          if (ad_race_pct > 0 && ad_watched.exists(addr) && $urandom_range(99) < ad_race_pct) begin
            longint unsigned ad_bits = PTE_A | PTE_D;
            longint unsigned value = mem_read(addr);
            longint unsigned set_value = value | ad_bits;
            longint unsigned clear_value = value & ~ad_bits;
            bit pick_clear = $urandom_range(1) == 1;
            longint unsigned edited = pick_clear ? clear_value : set_value;
            if (edited == value) edited = pick_clear ? set_value : clear_value;
            apply(addr, edited);
            ad_race_edits++;
          end
        end
      end

      // Make a random edit
      if (random_pct > 0 && candidates.size() > 0 && $urandom_range(99) < random_pct) begin
        int pick = $urandom_range(candidates.size() - 1);
        int value = $urandom_range(candidates[pick].values.size() - 1);
        apply(candidates[pick].addr, candidates[pick].values[value]);
      end
    end
  endtask

  always @(posedge clk) step();

endmodule
