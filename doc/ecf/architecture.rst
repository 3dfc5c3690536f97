Eigenvector clutter filter architecture
======================================

The eigenvector clutter filter is a pipeline of eight units on one clock. A block of N frames is corner-turned
so that every pixel's slow-time ensemble can be read in order, its correlation matrix is summed while the
samples pass into a block store, the eigen solver finds the clutter subspace while the block waits there, and
the projection filter then removes that subspace from every ensemble on the way out.

.. code-block:: text

   s_axis ──> ingest ──> corner turn ──> correlator ──────────> block store ──> filter ──> output ──> m_axis
               │          (2 banks)         │ C columns            ▲  (32K)       ▲
               │                            v                      │ publish      │ basis pages
               │                      eigen solver ────────────────┴──────────────┘
               │                      (iterations, Rayleigh-Ritz, rank)
               │                            ▲ start basis   │ status
   apb <──> control ────────────────────────┘               │
   irq <───────┘ <───────── counters, done ─────────────────┘

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Chapter
   * - Ingest
     - ``cfi_ecf_ingest``
     - Ingest
   * - Corner-turn buffer and pixel-major reader
     - ``cfi_ecf_corner_turn``
     - Corner turn
   * - Correlator
     - ``cfi_ecf_correlator``
     - Correlator
   * - Block store
     - ``cfi_ecf_block_store``
     - Block store
   * - Eigen solver, with the reciprocal square root and the Rayleigh-Ritz step
     - ``cfi_ecf_solver``, ``cfi_ecf_rsqrt``, ``cfi_ecf_jacobi``
     - Eigen solver, Rayleigh-Ritz step
   * - Projection filter
     - ``cfi_ecf_filter``
     - Filter
   * - Output
     - ``cfi_ecf_output``
     - Output
   * - Control
     - ``cfi_ecf_ctrl``
     - Control

Widths, number formats, register offsets and the beat types live in ``cfi_ecf_pkg``. The block shares only
the library modules with the color-flow processor: ``cfi_skid``, ``cfi_fifo``, ``cfi_sram_1p``,
``cfi_sram_1r1w`` and the assertion macros. Every memory larger than 4,096 bits is reached through one of the
two RAM wrappers.

Streams between units
---------------------

Units are joined by valid and ready handshakes. A beat is held stable from the cycle its valid rises until it
is taken, and valid never waits for ready. Every unit registers its ready towards its upstream neighbour.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Payload
   * - Ingest
     - Corner turn
     - Bank writes in arrival order, the bank release, and one descriptor per well-formed block with the
       configuration captured at its block start
   * - Corner turn
     - Correlator
     - ``cfi_ecf_beat_t``: one sample a beat, pixel-major, with the pixel and block markers and the block's
       configuration
   * - Correlator
     - Block store
     - The same beats, unchanged
   * - Correlator
     - Eigen solver
     - The N columns of the exact correlation matrix, one a cycle during the block's last pixel, and the trace
   * - Eigen solver
     - Filter
     - Basis rows written into the free page of the filter's basis store
   * - Eigen solver
     - Block store
     - One publication record per block, its basis page and rank
   * - Block store
     - Filter
     - ``cfi_ecf_filt_in_t``: the stored beat with its block's publication record
   * - Filter
     - Output
     - ``cfi_ecf_filt_beat_t``: the filtered sample in s19.12 with the markers, gain and rank

The configuration travels with the block. The ingest captures it on the edge that accepts the block start,
and no unit after the ingest reads the live registers.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Macros
   * - Corner-turn banks
     - 2 x 16,384 words of 32 bits, one port each
     - 16 fakeram7_2048x39
   * - Block store
     - 16,384 words of two samples, one port, writes and reads on alternate cycles
     - 16 fakeram7_2048x39
   * - Start-basis store
     - 64 rows of eight 32-bit start values, 1R1W with a write mask
     - fakeregfile_64x64, through the wrapper
   * - Basis pages of the filter
     - 2 pages of 32 rows of eight complex s1.22 values, one read copy for each filter pass
     - fakeregfile_64x64, through the wrapper

The correlation accumulators and the solver's matrices are flops.

Pipeline and budgets
--------------------

A block passes four stages: reception into a corner-turn bank (S = P·N cycles), the pixel-major read through
the correlator into the block store (S cycles), the solve (T cycles) and the filter pass to the output (S
cycles). All four run at once on different blocks.

Each corner-turn bank is owned by one side at a time. The writer releases a bank after the last beat of a
well-formed block and the reader may start on the next cycle. The reader releases it after its last read and
the writer may start on the next cycle. Both decisions are taken from registered state a cycle ahead, so a fixed
configuration never stalls the input. A dropped block never releases its bank, which the writer then reuses.

The correlator hands each column of C to the solver and clears it as the column takes its last product, on
sample m of the block's last pixel. A block followed by nothing is therefore solved, and the next block can
start on the next cycle. The correlator waits before a block's last pixel while the solver still holds its
correlation store, and those cycles count in the solve time.

A block's samples wait in the block store for S + T cycles. With T ≤ S that is at most 2S = 32,768 samples,
which is the store's size. The store releases a block to the filter only once the solver has published its
basis. The solver writes a basis page only after the filter has released it, and the filter alternates pages
block by block.

The solve time T(N, K, I) is given in the eigen solver chapter. T(32, 8, 8) is at most 8,192 cycles, so the
input runs at one sample a cycle for every legal configuration with T(N, K, I) ≤ P·N.
