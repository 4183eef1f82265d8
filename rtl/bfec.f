-f rtl/common.f
-f rtl/framer/framer.f
-f rtl/ldpc/ldpc.f
-f rtl/handoff/handoff.f
-f rtl/bch/bch.f
-f rtl/window/window.f
-f rtl/outer/outer.f
-f rtl/out/out.f
-f rtl/tx/tx.f
-f rtl/regs/regs.f
rtl/top/bfec_top.sv
