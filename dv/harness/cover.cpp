// Value coverage of random stimulus
#include "cover.h"

#include <cstdio>

CoverField::CoverField(const std::string &name, const std::vector<int> &values, const std::vector<std::string> &labels)
    : name_(name), values_(values), labels_(labels), hits_(values.size(), 0) {
  if (labels_.empty())
    for (int value : values_) labels_.push_back(std::to_string(value));
}

void CoverField::sample(int value) {
  for (size_t i = 0; i < values_.size(); ++i) {
    if (values_[i] != value) continue;
    ++hits_[i];
    return;
  }
  ++illegal_;
}

std::vector<int> CoverField::unreached() const {
  std::vector<int> missing;
  for (size_t i = 0; i < values_.size(); ++i)
    if (!hits_[i]) missing.push_back(values_[i]);
  return missing;
}

void CoverField::print() const {
  size_t reached_bins = 0;
  for (uint64_t hits : hits_) reached_bins += hits > 0;
  std::printf("cover %s: %zu of %zu values reached\n", name_.c_str(), reached_bins, values_.size());

  // Eight bins a line
  for (size_t i = 0; i < values_.size(); i += 8) {
    std::printf("   ");
    for (size_t j = i; j < values_.size() && j < i + 8; ++j)
      std::printf(" %8s:%-5llu", labels_[j].c_str(), static_cast<unsigned long long>(hits_[j]));
    std::printf("\n");
  }
  if (illegal_) std::printf("    %llu outside the legal values\n", static_cast<unsigned long long>(illegal_));
}

std::vector<int> value_range(int low, int high, int step) {
  std::vector<int> values;
  for (int value = low; value <= high; value += step) values.push_back(value);
  return values;
}
