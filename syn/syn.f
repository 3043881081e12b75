# synthesis-only sources read after rtl/qs.f
