// Resolution counts of the cll_sync metastability model

package cll_sync_meta_pkg;

  // Bits that settled at random, those of them that kept the old value, and
  // edges at which bits that moved together settled apart
  int unsigned random_bits = 0;
  int unsigned late_bits = 0;
  int unsigned split_edges = 0;

endpackage
