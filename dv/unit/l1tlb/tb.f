+incdir+rtl/include
+define+PST_L1_ANSWER_BOUND=8192
rtl/pst_l1_array.v
rtl/pst_l1_missq.v
rtl/pst_l1_errcnt.v
rtl/pst_l1_slots.v
rtl/pst_l1tlb.v
dv/sva/pst_l1tlb_sva.sv
dv/unit/l1tlb/tb_l1tlb.sv
