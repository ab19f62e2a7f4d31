#include <vector>

#include "../../model/sar_model.h"

extern "C" int lattice_edge(int addr, int rounds, int top_open, int* cls, int* qubit, int* lower, int* upper) {
  sar::Edge edge;
  if (!sar::edge_of(addr, rounds, top_open != 0, &edge)) return 0;
  *cls = edge.cls;
  *qubit = edge.qubit;
  *lower = edge.a;
  *upper = edge.b;
  return 1;
}

extern "C" int lattice_incident(int vertex, int rounds, int top_open, int index) {
  std::vector<int> list = sar::incident_edges(vertex, rounds, top_open != 0);
  return index >= 0 && index < int(list.size()) ? list[index] : -1;
}
