// Reference model imports

// Model instance
import "DPI-C" function chandle aa_model_new();
import "DPI-C" function void aa_model_free(input chandle model);

// Hardware reset: registers to defaults, unlocked, fill cleared
import "DPI-C" function void aa_model_reset(input chandle model);

// A crossing that starts at phase 0 of the locked grid; has_strobe is 0 when the
// strobe was missing. words are the four output words of this crossing, which
// leave 140 cycles after its cycle 0.
import "DPI-C" function void aa_model_crossing(
  input chandle model,
  input bit [383:0] links,
  input bit [7:0] fcmd,
  input bit has_strobe,
  output bit [127:0] words
);

// A strobe at any other phase, or any strobe while unlocked. Returns 1 when it
// was taken (first lock or relock) and then fills words for that crossing.
import "DPI-C" function bit aa_model_offphase_strobe(
  input chandle model,
  input bit [383:0] links,
  input bit [7:0] fcmd,
  output bit [127:0] words
);

// The same with the phase of the grid at which the strobe arrived (0 while
// unlocked). A relock at phase 13 still sends the output due in the next cycle,
// which the model counts before it flushes the crossings in flight.
import "DPI-C" function bit aa_model_strobe_at_phase(
  input chandle model,
  input bit [383:0] links,
  input bit [7:0] fcmd,
  input int phase,
  output bit [127:0] words
);

// Register access as seen at the commit of each I2C data byte. The first call
// after aa_model_edge is the I2C byte of that edge: a bank byte takes the store
// cycle that ends there, and a read of CRC byte 0 loads the snapshot. Later
// calls only look at or change the model's state, so reads are peeks.
import "DPI-C" function bit aa_model_i2c_write(input chandle model, input int addr, input int data);
import "DPI-C" function int aa_model_i2c_read(input chandle model, input int addr);

// One byte of the voted content of a bank changed outside I2C at the current
// edge (bank space address). It clears no FRESH bit and spoils no pass.
import "DPI-C" function void aa_model_backdoor_write(input chandle model, input int addr, input int data);
import "DPI-C" function void aa_model_backdoor_commit(input chandle model, input int bank, input int offset);

// Current edge, counted by the testbench one per rising edge of clk. The model
// first applies every walker read and publication before it. Returns 1 when the
// edge lies before one the model has already reached, and the calls then act at
// that later edge.
import "DPI-C" function int aa_model_edge(input chandle model, input longint at_edge);

// Edge B1 of the reset begun by aa_model_reset. The walker's first read ends at B1 + 2.
import "DPI-C" function void aa_model_reset_release(input chandle model, input longint b1);

// CRC-32 of the current image of a bank (0 for A, 1 for B)
import "DPI-C" function int aa_model_crc_image(input chandle model, input int bank);

// CRC_X and FRESH_X in the cycle that ends at the current edge, and the edge of
// the publication that loaded them (-1 before the first)
import "DPI-C" function void aa_model_crc_result(
  input chandle model,
  input int bank,
  output int crc,
  output bit fresh,
  output longint published
);

// First and last read edges F and L of the first pass over a bank with F after
// the given edge, if no further I2C bank byte takes a store cycle (-1 in reset)
import "DPI-C" function void aa_model_crc_next_pass(
  input chandle model,
  input int bank,
  input longint after,
  output longint first,
  output longint last
);

// Standardized features (24 x 10 bits, feature i in bits 10i+9:10i), raw
// energy, log correction, quality and output word (1 to 3, or 0 when not
// sent) of one slot of the crossing passed last
import "DPI-C" function void aa_model_slot_info(
  input chandle model,
  input int slot,
  output bit [239:0] features,
  output int raw_energy,
  output int corr,
  output int quality,
  output int valid,
  output int word_index
);

// Log correction of one slot of the crossing passed last before rounding: the
// head accumulator times its multiplier, and the head shift
import "DPI-C" function void aa_model_slot_head(
  input chandle model,
  input int slot,
  output longint product,
  output int shift
);

// Flags of one slot of the crossing passed last, bit k for AA_FLAG_* bit k
import "DPI-C" function int aa_model_slot_flags(input chandle model, input int slot);

// Position of one slot of the crossing passed last: the 9-bit means ubar and
// vbar, the corrections du and dv, U and V as the cluster word carries them
// (also computed for a cut cluster) and the POS_SAT flag. All are zero for an
// empty slot.
import "DPI-C" function void aa_model_slot_pos(
  input chandle model,
  input int slot,
  output int ubar,
  output int vbar,
  output int du,
  output int dv,
  output int u,
  output int v,
  output bit pos_sat
);

// du and dv of one slot before rounding: the head accumulator times its
// multiplier, and the head shift, for outputs 2 and 3
import "DPI-C" function void aa_model_slot_pos_head(
  input chandle model,
  input int slot,
  output longint du_product,
  output int du_shift,
  output longint dv_product,
  output int dv_shift
);

// Position rule alone: sat(floor((mean + delta) / 8), 0, 63)
import "DPI-C" function int aa_model_centroid(input int mean, input int delta);

// A second instance with the whole state of this one, banks and crossings in flight included
import "DPI-C" function chandle aa_model_clone(input chandle model);

// Exponential stage alone: the factor of a log correction z that multiplies
// the raw energy (X_19, or Y of the AA_NO_EXP build), as defined in the
// exponential stage document
import "DPI-C" function longint aa_model_exp(input int z);

// Correction event of one storage group (0 WTS, 1 REG, 2 CTL), counted in the
// group's upset counter
import "DPI-C" function void aa_model_upset_event(input chandle model, input int group);

// Shower generator: mode 0 physics-like, 1 full occupancy, 2 empty, 3 maximum
// exponent, 4 random codes. Cell i is in bits 7i+6:7i.
import "DPI-C" function chandle aa_shower_new(input int seed, input int mode);
import "DPI-C" function void aa_shower_next(input chandle gen, output bit [335:0] codes);

// Process id of the simulator, which keeps file names of parallel runs apart
import "DPI-C" function int aa_tb_process_id();
