# Reduced size configuration for layout trials, formal harnesses and the top_small bench
MTC_REDUCED_PARAMS := ReadTrackers=8 WriteTrackers=4 ReadSlots=16 WriteSlots=8 \
  CacheEntries=256 CacheWays=4 Mshrs=4 VictimSlots=2 LockEntries=4 PrefetchDepth=4 \
  Jobs=4 HashEntries=256 ErrLogEntries=8
