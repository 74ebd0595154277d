+incdir+include
-F common/common.f
-F ingest/ingest.f
-F presteer/presteer.f
-F combiner/combiner.f
-F wbank/wbank.f
-F cov/cov.f
-F solver/solver.f
-F regs/regs.f
top/ayb_top.v
