=============
Known Issues
=============

1. List
=======

Each line names a test that fails, a target that is missed or a feature that is
not built yet, with the reason. A test named here in double back-quotes (named
as ``top.<test>.<mode>.<seed>``) does not fail the regression.

.. table:: Known issues

   ====  ==========================================  ==========================================
   No.   Item                                        Reason
   ====  ==========================================  ==========================================
   ====  ==========================================  ==========================================
