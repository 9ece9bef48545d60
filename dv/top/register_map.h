// Register map read from the register table

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace harness {

struct RegisterField {
  std::string name;
  int msb = 0;
  int lsb = 0;
  uint16_t reset = 0;
};

struct Register {
  int address = 0;
  std::string name;
  std::string access;
  std::vector<RegisterField> fields;

  uint16_t mask() const;
  uint16_t reset_value() const;
  bool readable() const { return access != "WO"; }
  bool writable() const { return access != "RO"; }
};

class RegisterMap {
 public:
  // Load the table, or fail the run when it cannot be read
  explicit RegisterMap(const std::string& path);

  const Register& by_name(const std::string& name) const;
  const Register* by_address(int address) const;
  int address(const std::string& name) const { return by_name(name).address; }
  const std::vector<Register>& registers() const { return registers_; }

  // Field value placed at its bit position
  uint16_t field(const std::string& register_name, const std::string& field_name,
                 uint16_t value) const;

 private:
  std::vector<Register> registers_;
  std::map<std::string, size_t> index_by_name_;
};

// Path of the register table, from the repository root the tests run in
std::string default_register_table();

}  // namespace harness
