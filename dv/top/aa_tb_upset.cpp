// Upset injection into register copies
#include <cstdio>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_syms.h"

namespace {

struct Copy {
  void* data;
  int bits;
  std::string path;
};

std::vector<Copy> copies;

}  // namespace

// Collect every public value_reg of an aa_tmr_copy instance
extern "C" int aa_tb_upset_scan() {
  copies.clear();
  const VerilatedScopeNameMap* scopes = Verilated::threadContextp()->scopeNameMap();
  if (scopes == nullptr) return 0;
  for (const auto& entry : *scopes) {
    VerilatedVarNameMap* vars = entry.second->varsp();
    if (vars == nullptr) continue;
    auto found = vars->find("value_reg");
    if (found == vars->end()) continue;
    copies.push_back({found->second.datap(), static_cast<int>(found->second.entBits()), entry.first});
  }
  return static_cast<int>(copies.size());
}

extern "C" int aa_tb_upset_width(int index) {
  return (index >= 0 && index < static_cast<int>(copies.size())) ? copies[index].bits : 0;
}

extern "C" const char* aa_tb_upset_path(int index) {
  return (index >= 0 && index < static_cast<int>(copies.size())) ? copies[index].path.c_str() : "";
}

// Flip one stored bit. Verilator keeps vectors little endian in bytes on the
// hosts we run, so the bit sits in byte bit/8 of the variable's storage.
extern "C" int aa_tb_upset_flip(int index, int bit) {
  if (index < 0 || index >= static_cast<int>(copies.size())) return 0;
  if (bit < 0 || bit >= copies[index].bits) return 0;
  unsigned char* bytes = static_cast<unsigned char*>(copies[index].data);
  bytes[bit / 8] ^= static_cast<unsigned char>(1u << (bit % 8));
  return 1;
}
