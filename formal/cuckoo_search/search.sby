# =============================================================================
# search.sby : the kick search hands over only valid paths
# =============================================================================
# Run from this folder. One search of inv_cuckoo_search at 32 entries a bank
# (4 rows a half, the fewest that hold a four-move path), keys in their low
# 4 bits (every pair of buckets is the home of exactly one key), zero seed,
# at most 3 reads outstanding as in the slot pipeline.
#
# eager        Bounded proof, depth 36, with every read issued and returned
#              as early as allowed. Every reported path is valid and no
#              read is outstanding when the search reports. In CI.
# paths        As eager with free read issue and return, depth 25. Not in CI.
# eager_two    A two-move path is reported. Expects its assertion to fail.
# eager_three  A three-move path is reported. Expects its assertion to fail.
#
# The seed is zero because the CRC is linear, so a seed adds a constant to
# each bucket index and only renames the rows of a half. A failed search
# steps through all 340 pairs of levels 1 to 4, far beyond these bounds, so
# the check that no valid path was missed (COMPLETE) is left out here.

[tasks]
eager
paths
eager_two
eager_three

[options]
mode bmc
eager: depth 36
paths: depth 25
eager_two: depth 30
eager_two: expect fail
eager_three: depth 46
eager_three: expect fail

[engines]
abc bmc3

[script]
eager: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=3 -G COMPLETE=0 -G EAGER=1 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
paths: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=3 -G COMPLETE=0 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
eager_two: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=3 -G COMPLETE=0 -G EAGER=1 -G REACH=2 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
eager_three: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=3 -G COMPLETE=0 -G EAGER=1 -G REACH=3 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
prep -top search_formal_top
memory_map
opt -fast

[files]
../../rtl/pkg/inv_pkg.sv
../../rtl/common/inv_assert.svh
../../rtl/common/inv_ram_sp.sv
../../rtl/lookup/inv_cuckoo_search.sv
search_formal_top.sv
