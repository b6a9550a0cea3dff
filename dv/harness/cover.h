// Value coverage of random stimulus
#ifndef LM_COVER_H
#define LM_COVER_H

#include <cstdint>
#include <string>
#include <vector>

// One bin per legal value of a field, as a coverpoint with a bin per value
class CoverField {
 public:
  CoverField(const std::string &name, const std::vector<int> &values, const std::vector<std::string> &labels = {});

  void sample(int value);
  std::vector<int> unreached() const;
  uint64_t illegal() const { return illegal_; }
  const std::string &name() const { return name_; }
  void print() const;

 private:
  std::string name_;
  std::vector<int> values_;
  std::vector<std::string> labels_;
  std::vector<uint64_t> hits_;
  uint64_t illegal_ = 0;
};

std::vector<int> value_range(int low, int high, int step = 1);

#endif
