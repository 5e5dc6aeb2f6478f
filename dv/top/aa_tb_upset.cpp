// Upset injection into scanned control flops
#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_syms.h"

namespace {

struct Target {
  void* data;
  int bits;
  int depth;
  int element_bytes;
  bool writable;
  std::string unit;
  std::string kind;
  std::string path;
};

struct Unit {
  std::string name;
  long data_flops;
  long control_flops;
  int targets;
};

struct Reach {
  std::string prefix;
  int registers;
};

std::vector<Target> targets;
std::vector<Unit> units;
std::vector<Reach> reaches;
std::string scan_status;
std::string last_error;

// Scope names below the device, with Verilator's bracket escapes undone
std::string plain_scope(const std::string& name) {
  std::string text = name;
  const std::pair<const char*, const char*> escapes[] = {{"__BRA__", "["}, {"__KET__", "]"}};
  for (const auto& escape : escapes) {
    size_t at;
    while ((at = text.find(escape.first)) != std::string::npos) text.replace(at, 7, escape.second);
  }
  return text;
}

int unit_index(const std::string& name) {
  for (size_t k = 0; k < units.size(); k++) {
    if (units[k].name == name) return static_cast<int>(k);
  }
  return -1;
}

}  // namespace

// Read the scan's target list and find every target among the public variables
extern "C" int aa_tb_upset_load(const char* file, const char* device) {
  targets.clear();
  units.clear();
  reaches.clear();
  scan_status = "missing";
  last_error.clear();

  // Index the scopes of the device by their plain names
  std::map<std::string, const VerilatedScope*> scopes;
  const VerilatedScopeNameMap* names = Verilated::threadContextp()->scopeNameMap();
  if (names == nullptr) {
    last_error = "Verilator has no scope table";
    return -1;
  }
  const std::string prefix = std::string(device) + ".";
  for (const auto& entry : *names) {
    std::string name = plain_scope(entry.first);
    size_t at = name.find(prefix);
    if (at != std::string::npos) {
      scopes[name.substr(at + prefix.size())] = entry.second;
    } else if (name.size() >= prefix.size() &&
               name.compare(name.size() - prefix.size(), prefix.size(), "." + std::string(device)) == 0) {
      scopes[std::string()] = entry.second;
    }
  }

  std::ifstream input(file);
  if (!input) {
    last_error = std::string("cannot read ") + file;
    return -1;
  }
  std::string line;
  int number = 0;
  while (std::getline(input, line)) {
    number++;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string tag;
    fields >> tag;
    if (tag == "status") {
      std::getline(fields, scan_status);
      if (!scan_status.empty() && scan_status[0] == ' ') scan_status.erase(0, 1);
      continue;
    }
    if (tag == "unit") {
      Unit unit{"", 0, 0, 0};
      if (!(fields >> unit.name >> unit.data_flops >> unit.control_flops)) {
        last_error = "unparsed unit line " + std::to_string(number);
        return -1;
      }
      units.push_back(unit);
      continue;
    }
    if (tag == "reaches") {
      Reach reach{"", 0};
      if (!(fields >> reach.prefix >> reach.registers)) {
        last_error = "unparsed reaches line " + std::to_string(number);
        return -1;
      }
      reaches.push_back(reach);
      continue;
    }
    std::string unit, kind, scope, var;
    int width = 0, depth = 0;
    if (tag != "flop" || !(fields >> unit >> kind >> scope >> var >> width >> depth)) {
      last_error = "unparsed line " + std::to_string(number) + ": " + line;
      return -1;
    }

    // Every scanned flop must be reachable, with the width the scan found
    std::string path = scope == "." ? var : scope + "." + var;
    auto found_scope = scopes.find(scope == "." ? std::string() : scope);
    if (found_scope == scopes.end() || found_scope->second->varsp() == nullptr) {
      last_error = "no public scope for " + path;
      return -1;
    }
    auto found = found_scope->second->varsp()->find(var.c_str());
    if (found == found_scope->second->varsp()->end()) {
      last_error = "no public variable for " + path;
      return -1;
    }
    const VerilatedVar& variable = found->second;
    int elements = 1;
    for (int dim = 1; dim <= variable.udims(); dim++) elements *= variable.elements(dim);
    if (static_cast<int>(variable.entBits()) < width || elements != depth) {
      last_error = "scanned shape of " + path + " differs from the simulator's";
      return -1;
    }
    int index = unit_index(unit);
    if (index < 0) {
      last_error = "flop " + path + " of unknown unit " + unit;
      return -1;
    }
    units[index].targets++;
    targets.push_back({variable.datap(), width, depth, static_cast<int>(variable.entSize()),
                       variable.isPublicRW(), unit, kind, path});
  }
  return static_cast<int>(targets.size());
}

extern "C" const char* aa_tb_upset_error() { return last_error.c_str(); }
extern "C" const char* aa_tb_upset_status() { return scan_status.c_str(); }
extern "C" int aa_tb_upset_units() { return static_cast<int>(units.size()); }

extern "C" const char* aa_tb_upset_unit_name(int index) {
  return (index >= 0 && index < static_cast<int>(units.size())) ? units[index].name.c_str() : "";
}

extern "C" int aa_tb_upset_unit_data(int index) {
  return (index >= 0 && index < static_cast<int>(units.size())) ? units[index].data_flops : 0;
}

extern "C" int aa_tb_upset_unit_control(int index) {
  return (index >= 0 && index < static_cast<int>(units.size())) ? units[index].control_flops : 0;
}

// Instances that the campaign must reach, and the registers the scan found in each
extern "C" int aa_tb_upset_reaches() { return static_cast<int>(reaches.size()); }

extern "C" const char* aa_tb_upset_reach_prefix(int index) {
  return (index >= 0 && index < static_cast<int>(reaches.size())) ? reaches[index].prefix.c_str() : "";
}

extern "C" int aa_tb_upset_reach_registers(int index) {
  return (index >= 0 && index < static_cast<int>(reaches.size())) ? reaches[index].registers : 0;
}

extern "C" int aa_tb_upset_width(int index) {
  return (index >= 0 && index < static_cast<int>(targets.size())) ? targets[index].bits : 0;
}

extern "C" int aa_tb_upset_depth(int index) {
  return (index >= 0 && index < static_cast<int>(targets.size())) ? targets[index].depth : 0;
}

extern "C" const char* aa_tb_upset_path(int index) {
  return (index >= 0 && index < static_cast<int>(targets.size())) ? targets[index].path.c_str() : "";
}

extern "C" const char* aa_tb_upset_unit(int index) {
  return (index >= 0 && index < static_cast<int>(targets.size())) ? targets[index].unit.c_str() : "";
}

extern "C" const char* aa_tb_upset_kind(int index) {
  return (index >= 0 && index < static_cast<int>(targets.size())) ? targets[index].kind.c_str() : "";
}

// Flip one stored bit of one element of a target that the scope table lets C code write.
// Verilator keeps vectors little endian in bytes on the hosts we run, so the bit sits in
// byte bit/8 of the element.
extern "C" int aa_tb_upset_write(int index, int element, int bit) {
  if (index < 0 || index >= static_cast<int>(targets.size())) return 0;
  const Target& target = targets[index];
  if (!target.writable || bit < 0 || bit >= target.bits || element < 0 || element >= target.depth) return 0;
  unsigned char* bytes = static_cast<unsigned char*>(target.data) + element * target.element_bytes;
  bytes[bit / 8] ^= static_cast<unsigned char>(1u << (bit % 8));
  return 1;
}

// Errors reported by the simulator itself, such as failed assertions
extern "C" int aa_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// Keep running past failed assertions, so that each one is charged to its upset
extern "C" void aa_tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

// Read the low 32 bits of one element, for checks that watch a control register
extern "C" int aa_tb_upset_value(int index, int element) {
  if (index < 0 || index >= static_cast<int>(targets.size())) return 0;
  const Target& target = targets[index];
  if (element < 0 || element >= target.depth) return 0;
  const unsigned char* bytes = static_cast<const unsigned char*>(target.data) + element * target.element_bytes;
  unsigned value = 0;
  for (int byte = 0; byte < 4 && byte < target.element_bytes; byte++) value |= static_cast<unsigned>(bytes[byte]) << (8 * byte);
  if (target.bits < 32) value &= (1u << target.bits) - 1u;
  return static_cast<int>(value);
}
