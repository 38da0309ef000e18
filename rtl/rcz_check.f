-F rcz.f
-F check.f
