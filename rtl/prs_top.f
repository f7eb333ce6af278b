+incdir+rtl/include
-f rtl/common/files.f
-f rtl/seq/files.f
-f rtl/wf/files.f
-f rtl/dec/files.f
-f rtl/act/files.f
-f rtl/tbl/files.f
-f rtl/lut/files.f
-f rtl/dq/files.f
-f rtl/cor/files.f
-f rtl/top/files.f
