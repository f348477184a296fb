// Write tag reference model

#include "ref_mem_tags.h"

#include <cstdio>
#include <cstdlib>

namespace ref_mem_tags {

// Start with every tag open and empty, so none is readable
void TagModel::reset() {
  count_.fill(0);
  closed_.fill(false);
}

// Reopen a tag for a new region
void TagModel::open(int tag) { closed_[tag] = false; }

// Close a tag after the command of its last write
void TagModel::close(int tag) { closed_[tag] = true; }

// Count a write from the acceptance of its command
void TagModel::command(int tag) { count_[tag]++; }

// Retire a write at its response
void TagModel::response(int tag) {
  if (count_[tag] == 0) {
    std::printf("ref_mem_tags: response for tag %d with no write counted\n", tag);
    std::exit(2);
  }
  count_[tag]--;
}

// Forget writes that an abort dropped or completed
void TagModel::clear_counts() { count_.fill(0); }

// Allow reads of a region once its tag is closed and every write has its response
bool TagModel::readable(int tag) const { return closed_[tag] && count_[tag] == 0; }

}  // namespace ref_mem_tags
