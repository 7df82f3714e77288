// Sharer state of the grant table as the ports show it, built as part of yl2_ref.c. A sharer
// bit is written at the lookup of a request, some cycle between its issue and its grant, so each
// core keeps the cycles in which its bit may be set and the cycle from which it is surely set.

static int evicting(int core, uint64_t line) {
  request_t *request = find_request(core, line);
  return request && (request->opcode == OPC_EVICT_CLEAN || request->opcode == OPC_EVICT_DIRTY);
}

static int requesting(int core, uint64_t line) {
  request_t *request = find_request(core, line);
  return request && (request->opcode == OPC_READ_SHARED || request->opcode == OPC_READ_UNIQUE ||
                     request->opcode == OPC_UPGRADE);
}

static void sharer_end(sharing_t *sharing) {
  if (sharing->sharer_from == NEVER) return;
  sharing->sharer_from = NEVER;
  sharing->sharer_until = now;
  sharing->sharer_before = 1;
}

// the bit may have been set at some cycle from `from` to now
static int sharer_possible(const sharing_t *sharing, uint64_t from) {
  return sharing->sharer_from != NEVER || (sharing->sharer_before && sharing->sharer_until >= from);
}

static void dir_issue(line_t *entry, int core, int opcode) {
  sharing_t *sharing = &entry->sharing[core];
  switch (opcode) {
    case OPC_READ_SHARED:
    case OPC_READ_UNIQUE:
    case OPC_UPGRADE:
      if (sharing->sharer_from == NEVER) sharing->sharer_from = now;
      break;

    // the bit stays until the eviction is looked up, and an owner's until then as well
    case OPC_EVICT_CLEAN:
    case OPC_EVICT_DIRTY:
      sharing->evict_owned = entry->l1[core] >= ST_E;
      sharing->held_since = NEVER;
      sharing->owned_since = NEVER;
      break;
  }
}

// A core that held the line through the whole of a request, from before its issue to its grant,
// held it at the request's lookup and had to be snooped.
static void dir_grant(line_t *entry, int core, const request_t *request, int state) {
  uint64_t addr = entry->line << 6;
  const char *name = opcode_names[request->opcode & 7];

  switch (request->opcode) {
    case OPC_READ_SHARED:
    case OPC_READ_UNIQUE:
    case OPC_UPGRADE:
      if (state != GNT_S && state != GNT_E) break;
      if (request->opcode == OPC_READ_SHARED && state == GNT_S) {
        int others = 0;
        for (int other = 0; other < CORES; other++)
          if (other != core && sharer_possible(&entry->sharing[other], request->issued)) others = 1;
        if (!others)
          fail(core, addr, GNT_E, GNT_S, "ReadShared granted S while no other core could be a sharer");
      }
      if (entry->l1[core] == ST_I) entry->sharing[core].held_since = now;
      if (state == GNT_E && entry->l1[core] < ST_E) entry->sharing[core].owned_since = now;
      break;

    case OPC_EVICT_CLEAN:
    case OPC_EVICT_DIRTY:
      sharer_end(&entry->sharing[core]);
      entry->sharing[core].evict_owned = 0;
      break;

    case OPC_READ_UNCACHED:
      for (int other = 0; other < CORES; other++)
        if (other != core && entry->l1[other] >= ST_E &&
            entry->sharing[other].owned_since <= request->issued)
          fail(core, addr, ST_S, (uint64_t)entry->l1[other],
               "ReadUncached granted while core %d kept E or M throughout without a SnoopDowngrade",
               other);
      break;

    case OPC_ATOMIC:
      if (!amo_enabled) break;
      // fall through
    case OPC_WRITE_UNCACHED:
      for (int other = 0; other < CORES; other++)
        if (other != core && entry->l1[other] != ST_I &&
            entry->sharing[other].held_since <= request->issued)
          fail(core, addr, ST_I, (uint64_t)entry->l1[other],
               "%s granted while core %d held the line throughout without a SnoopInvalidate", name,
               other);
      break;
  }
}

// Rule 4 is the one window in which a core that holds nothing may be snooped: its eviction has
// been sent and not yet granted, and the line was its own when it sent it.
static void dir_snoop(line_t *entry, int core, int opcode, int state_after) {
  sharing_t *sharing = &entry->sharing[core];
  uint64_t addr = entry->line << 6;
  int held = entry->l1[core] != ST_I;
  int in_flight = evicting(core, entry->line);
  int allowed = held || (in_flight && sharing->sharer_from != NEVER);

  if (!allowed && !(entry->state_lost && opcode == 0))
    fail(core, addr, 1, 0, "%s to a core that holds nothing%s",
         opcode ? "SnoopDowngrade" : "SnoopInvalidate",
         in_flight ? " and evicts a line it did not hold" : " and has no eviction in flight");
  else if (opcode == 1 && entry->l1[core] < ST_E && !(in_flight && sharing->evict_owned))
    fail(core, addr, ST_E, (uint64_t)entry->l1[core], "SnoopDowngrade to a core that is not the owner");

  sharing->owned_since = NEVER;
  sharing->evict_owned = 0;
  if (!state_after) {
    sharing->held_since = NEVER;
    if (!in_flight && !requesting(core, entry->line)) sharer_end(sharing);
  }
}

// an I/O write request invalidates every L1 copy before its grant, and so before its response
static void dir_io_write(line_t *entry, const op_t *op) {
  int writes = 0;
  for (int word = 0; word < WORDS; word++) writes |= op->mask[word] != 0;
  if (!writes) return;
  for (int core = 0; core < CORES; core++)
    if (entry->l1[core] != ST_I && entry->sharing[core].held_since <= op->issued)
      fail(IO_SOURCE, entry->line << 6, ST_I, (uint64_t)entry->l1[core],
           "I/O write answered while core %d held the line throughout without a SnoopInvalidate",
           core);
}

// an I/O read beat comes after its line request was granted, which downgrades an owner
static void dir_io_read(line_t *entry, uint64_t from) {
  for (int core = 0; core < CORES; core++)
    if (entry->l1[core] >= ST_E && entry->sharing[core].owned_since <= from)
      fail(IO_SOURCE, entry->line << 6, ST_S, (uint64_t)entry->l1[core],
           "I/O read returned while core %d kept E or M throughout without a SnoopDowngrade", core);
}
