// L2-hit probe records

`timescale 1ns / 1ps

`include "dz_defs.vh"

package dz_hit_probe_pkg;

  localparam int PORTS = 1 << `DZ_PORT_W;
  localparam int SLOTS = 1 << `DZ_SLOT_W;

  // Record index of the holding register's probe, after the miss slots
  localparam int HOLD = SLOTS;
  localparam int SLICES = 4;
  localparam int RING = 65536;

  // What a slice pipeline took in one cycle
  localparam byte TOOK_NOTHING = 0;
  localparam byte TOOK_REQUEST = 1;
  localparam byte TOOK_FENCE = 2;
  localparam byte TOOK_FILL = 3;
  localparam byte TOOK_REPLAY = 4;
  localparam byte TOOK_SWEEP = 5;
  localparam byte TOOK_WRITE = 6;
  localparam int TOOK_KINDS = 7;

  // Slice side of the latest send of each slot
  typedef struct {
    longint take_first;
    longint take_last;
    int takes;
    int retries;
    longint slice_return;
    bit from_walk;
  } slice_side_t;

  // One miss slot's life, from the cycle it is taken to the response
  typedef struct {
    int port;
    int slot;
    int tag;
    int slice;
    longint alloc;
    longint first_send;
    longint last_send;
    int sends;
    int restarts;
    int fence_restarts;
    longint l1_return;
    longint answer;
    longint response;
    slice_side_t side;
  } episode_t;

  bit enabled = 1'b0;
  bit enabled_read = 1'b0;

  episode_t episodes[$];
  int episode_at[longint];
  slice_side_t slice_side[PORTS][SLOTS+1];
  byte took[SLICES][RING];
  int mismatches = 0;

  // Why ready was low while a request was presented
  localparam int WAIT_HOLD = 0;
  localparam int WAIT_ANSWER = 1;
  localparam int WAIT_FENCE = 2;
  localparam int WAIT_OTHER = 3;
  localparam int WAIT_KINDS = 4;

  // Request presented with ready low: cycles waited, by port and acceptance cycle
  int present_wait[longint];
  int present_why[longint][WAIT_KINDS];

  function automatic bit on();
    if (!enabled_read) begin
      enabled_read = 1'b1;
      enabled = $test$plusargs("hit_probe");
    end
    return enabled;
  endfunction

  function automatic longint key(int port, int tag, longint cycle);
    return (longint'(port) << 56) | (longint'(tag) << 48) | cycle;
  endfunction

  // Port of an L1 instance from its path: the core index, then the side index (I 0, D 1)
  function automatic int port_of(string path);
    int index[$];
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") begin
        int value = 0;
        int j = i + 1;
        while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
          value = value * 10 + (path[j] - "0");
          j++;
        end
        index.push_back(value);
      end
    end
    if (index.size() < 2) return -1;
    return 2 * index[index.size()-2] + index[index.size()-1];
  endfunction

endpackage
