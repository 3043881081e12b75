# synthesis-only sources read after rtl/qs.f
syn/qs_issue_loop_syn.sv
