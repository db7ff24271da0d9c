# =============================================================================
# search.sby : the kick search hands over only valid paths
# =============================================================================
# Run from this folder. One search of inv_cuckoo_search at 32 entries a bank
# (4 rows a half, the fewest that hold a four-move path), keys in their low
# 4 bits, zero seed, at most 6 reads outstanding as in the slot pipeline.
#
# eager        Bounded proof, depth 40, with every read issued and returned
#              as early as allowed. Every reported path is valid and no
#              read is outstanding when the search reports. In CI.
# walk         Unbounded proof by induction of depth 2, with free read
#              issue and return. A failed search reports only after every
#              one of the 85 pairs of levels 0 to 3 has passed the check
#              stage or been skipped as two dead nodes, with no read
#              outstanding. The lemmas that make it inductive are asserted
#              with it. In CI.
# complete     As eager, depth 92, which holds the earliest failure (step
#              91), and a reported failure must have no valid path of up
#              to four moves. Does not finish.
# paths        As eager with free read issue and return, depth 23. Not in CI.
# eager_two    A two-move path is reported. Expects its assertion to fail.
# eager_three  A three-move path is reported. Expects its assertion to fail.
# eager_four   A four-move path is reported. Expects its assertion to fail.
# eager_fail   A failure is reported. Expects its assertion to fail.
#
# The seed is zero because the CRC is linear, so a seed adds a constant to
# each bucket index and only renames the rows of a half.

[tasks]
eager
walk
complete
paths
eager_two
eager_three
eager_four
eager_fail

[options]
~walk: mode bmc
walk: mode prove
eager: depth 40
walk: depth 2
complete: depth 92
paths: depth 23
eager_two: depth 20
eager_two: expect fail
eager_three: depth 24
eager_three: expect fail
eager_four: depth 40
eager_four: expect fail
eager_fail: depth 150
eager_fail: expect fail

[engines]
~walk: abc bmc3
walk: smtbmc yices

[script]
eager: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=0 -G EAGER=1 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
walk: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=0 -G WALK=1 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
complete: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=1 -G EAGER=1 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
paths: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=0 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
eager_two: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=0 -G EAGER=1 -G REACH=2 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
eager_three: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=0 -G EAGER=1 -G REACH=3 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
eager_four: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=0 -G EAGER=1 -G REACH=4 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
eager_fail: read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -G BANK_ENTRIES=32 -G KEY_BITS=4 -G QUEUE_DEPTH=6 -G COMPLETE=0 -G EAGER=1 -G REACH_FAIL=1 --top search_formal_top inv_pkg.sv inv_ram_sp.sv inv_cuckoo_search.sv search_formal_top.sv
prep -top search_formal_top
memory_map
opt -fast

[files]
../../rtl/pkg/inv_pkg.sv
../../rtl/common/inv_assert.svh
../../rtl/common/inv_ram_sp.sv
../../rtl/lookup/inv_cuckoo_search.sv
search_formal_top.sv
