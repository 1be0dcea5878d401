// Packet records, the payload format, random numbers and error reporting

typedef enum int {
  FAULT_NONE,
  FAULT_LENGTH,
  FAULT_EARLY_LAST,
  FAULT_NO_LAST,
  FAULT_KEEP,
  FAULT_MCAST
} fault_e;

typedef struct {
  int     seq;
  int     qid;
  int     iport;
  int     prio;
  int     length;
  bit     ecn;
  fault_e fault;
  int     length_field;
  int     beats;
  int     fault_beat;
  int     keep_count;
  int     hdr_offset;
  bit     ipv6;
  int     copies;
} packet_t;

typedef struct {
  bit active;
  int seq;
  int qid;
  int length;
  int beats;
  int beat;
  bit ok;
} rx_state_t;

localparam int HEADER_BYTES = 8;
localparam int MAX_ERRORS = 100;
localparam int PRINT_LIMIT = 40;
localparam real CLOCK_HZ = 425.0e6;

longint cycle;
int tb_errors;
string phase = "start";

bit test_over;

// Random numbers
//
// We keep our own xorshift generators so that a seed gives the same traffic in
// both simulators, whatever order they run the processes in.
longint unsigned random_state[3];
localparam int RNG_TEST = 0;
localparam int RNG_INGRESS = 1;
localparam int RNG_MAC = 2;

function automatic void seed_random(int seed);
  for (int stream = 0; stream < 3; stream++)
    random_state[stream] = 64'h9E37_79B9_7F4A_7C15 * longint'(seed * 3 + stream + 1);
endfunction

// In the C++ of the Verilator model, each call of a task or function gets a
// copy of its body, and the tests make thousands of calls to a few helpers,
// which came to over a million lines. A class method is compiled once, so
// those helpers keep their bodies in a class and their names in the module
// only forward the call.
class common_bodies;
  static function void tb_error(string message);
    tb_errors++;
    if (tb_errors <= PRINT_LIMIT) $display("tb error at cycle %0d: %s", cycle, message);
  endfunction

  // One verdict line per run. Code after $finish can still run in the same
  // time step, so the flag keeps a later line from following it.
  static function void fail(string reason);
    if (test_over) return;
    test_over = 1'b1;
    gm_report();
    $display("TEST FAILED: %s (%s)", reason, phase);
    $finish;
  endfunction

  static function int unsigned next_random(int stream);
    longint unsigned state = random_state[stream];
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    random_state[stream] = state;
    return state[63:32];
  endfunction
endclass

function automatic void tb_error(string message);
  common_bodies::tb_error(message);
endfunction

function automatic void fail(string reason);
  common_bodies::fail(reason);
endfunction

function automatic int unsigned next_random(int stream);
  return common_bodies::next_random(stream);
endfunction

// Uniform in low..high
function automatic int random_range(int stream, int low, int high);
  return low + int'(next_random(stream) % (high - low + 1));
endfunction

function automatic bit random_chance(int stream, int per_mille);
  return int'(next_random(stream) % 1000) < per_mille;
endfunction

// Payload
//
// The first eight bytes hold the sequence number, the queue and the length,
// little endian. Every later byte is a function of the sequence number and its
// own offset, so a byte from another packet or another offset shows.
function automatic logic [7:0] payload_byte(int seq, int qid, int length, int index);
  case (index)
    0: return seq[7:0];
    1: return seq[15:8];
    2: return seq[23:16];
    3: return seq[31:24];
    4: return qid[7:0];
    5: return qid[15:8];
    6: return length[7:0];
    7: return length[15:8];
    default: return 8'(seq * 131 + index * 7 + (index >> 7) * 29 + (seq >> 8));
  endcase
endfunction

function automatic data_t payload_beat(int seq, int qid, int length, int beat);
  data_t data;
  for (int lane = 0; lane < KEEP_W; lane++)
    data[8*lane+:8] = payload_byte(seq, qid, length, beat * KEEP_W + lane);
  return data;
endfunction

function automatic int cells_of_length(int length);
  return (length + CELL_BYTES - 1) / CELL_BYTES;
endfunction

function automatic keep_t keep_of_count(int count);
  keep_t keep = '0;
  for (int lane = 0; lane < KEEP_W; lane++) keep[lane] = lane < count;
  return keep;
endfunction

// Bytes on the last beat of a well formed packet
function automatic int last_beat_bytes(int length);
  return length - CELL_BYTES * (cells_of_length(length) - 1);
endfunction
