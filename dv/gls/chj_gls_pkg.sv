// Gate-level port recorder state

package chj_gls_pkg;

  // Recorders that have opened a trace in this run
  int unsigned recording = 0;

endpackage
