// Register map read from the register table

#include "register_map.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace harness {

namespace {

std::vector<std::string> split_csv_line(const std::string& line) {
  std::vector<std::string> cells;
  std::string cell;
  std::istringstream stream(line);
  while (std::getline(stream, cell, ',')) cells.push_back(cell);
  return cells;
}

[[noreturn]] void fail(const std::string& message) {
  std::printf("ERROR register table: %s\n", message.c_str());
  std::exit(2);
}

}  // namespace

uint16_t Register::mask() const {
  uint32_t value = 0;
  for (const auto& field : fields) {
    for (int bit = field.lsb; bit <= field.msb; bit++) value |= 1u << bit;
  }
  return static_cast<uint16_t>(value);
}

uint16_t Register::reset_value() const {
  uint32_t value = 0;
  for (const auto& field : fields) value |= static_cast<uint32_t>(field.reset) << field.lsb;
  return static_cast<uint16_t>(value);
}

RegisterMap::RegisterMap(const std::string& path) {
  std::ifstream file(path);
  if (!file) fail("cannot open " + path);

  // Skip the header, then take one field per line
  std::string line;
  std::getline(file, line);
  while (std::getline(file, line)) {
    if (line.empty()) continue;
    auto cells = split_csv_line(line);
    if (cells.size() < 7) fail("short line: " + line);
    int address = static_cast<int>(std::strtol(cells[0].c_str(), nullptr, 0));
    const std::string& name = cells[1];
    auto found = index_by_name_.find(name);
    if (found == index_by_name_.end()) {
      index_by_name_[name] = registers_.size();
      registers_.push_back(Register{address, name, cells[5], {}});
      found = index_by_name_.find(name);
    }
    RegisterField field;
    field.name = cells[2];
    field.msb = std::atoi(cells[3].c_str());
    field.lsb = std::atoi(cells[4].c_str());
    field.reset = static_cast<uint16_t>(std::strtol(cells[6].c_str(), nullptr, 0));
    registers_[found->second].fields.push_back(field);
  }
  if (registers_.empty()) fail("no registers in " + path);
}

const Register& RegisterMap::by_name(const std::string& name) const {
  auto found = index_by_name_.find(name);
  if (found == index_by_name_.end()) fail("no register " + name);
  return registers_[found->second];
}

const Register* RegisterMap::by_address(int address) const {
  for (const auto& reg : registers_) {
    if (reg.address == address) return &reg;
  }
  return nullptr;
}

uint16_t RegisterMap::field(const std::string& register_name, const std::string& field_name,
                            uint16_t value) const {
  for (const auto& field : by_name(register_name).fields) {
    if (field.name != field_name) continue;
    uint32_t width_mask = (1u << (field.msb - field.lsb + 1)) - 1;
    return static_cast<uint16_t>((value & width_mask) << field.lsb);
  }
  fail("no field " + register_name + "." + field_name);
}

std::string default_register_table() {
  const char* root = std::getenv("JR_REPO_ROOT");
  return std::string(root ? root : ".") + "/sw/regs.csv";
}

}  // namespace harness
