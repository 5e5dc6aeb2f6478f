// Model slot log and probe models

// One slot of a taken crossing as the model computed it
typedef struct {
  longint index;
  int slot;
  int z;
  longint product;
  int shift;
  int quality;
  int flags;
  int valid;
  int word;
} slot_entry_t;

bit slot_log_on = 1'b0;
slot_entry_t slot_log[$];

// Extra model instances that see every crossing the main model sees. Each
// counts the crossings whose words differ from those of the main model.
chandle probe_model[$];
longint probe_differs[$];

// Log the slots of a crossing and pass it to the probe models
function automatic void probe_crossing(bit offphase, int phase, bit has_strobe, bit [`AA_LINKS_W-1:0] links,
                                       bit [7:0] fcmd, bit taken, bit [127:0] words);
  if (taken && slot_log_on) begin
    for (int slot = 0; slot < 3; slot++) begin
      slot_entry_t entry;
      bit [239:0] features;
      int raw;
      aa_model_slot_info(model, slot, features, raw, entry.z, entry.quality, entry.valid, entry.word);
      entry.flags = aa_model_slot_flags(model, slot);
      aa_model_slot_head(model, slot, entry.product, entry.shift);
      entry.index = crossing_index;
      entry.slot = slot;
      slot_log.push_back(entry);
    end
  end
  foreach (probe_model[k]) begin
    bit [127:0] probe_words;
    bit probe_taken = 1'b1;
    if (offphase) probe_taken = aa_model_strobe_at_phase(probe_model[k], links, fcmd, phase, probe_words);
    else aa_model_crossing(probe_model[k], links, fcmd, has_strobe, probe_words);
    if (probe_taken != taken || (taken && probe_words != words)) probe_differs[k]++;
  end
endfunction

// Add a probe model with the whole state of the main model
function automatic int probe_add();
  probe_model.push_back(aa_model_clone(model));
  probe_differs.push_back(0);
  return probe_model.size() - 1;
endfunction

// Drop every probe model
function automatic void probe_clear();
  foreach (probe_model[k]) aa_model_free(probe_model[k]);
  probe_model.delete();
  probe_differs.delete();
endfunction
