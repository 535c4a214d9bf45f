+define+EB_SMALL
-f rtl/eb_large.f
